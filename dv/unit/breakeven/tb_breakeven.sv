// =============================================================================
// tb_breakeven.sv : break-even unit and shared datapath testbench
// =============================================================================

`timescale 1ns / 100ps

module tb_breakeven;
  import pnc_pkg::*;
  import pnc_model_dec_pkg::*;

  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int MAX_REPORTS = 40;
  localparam int BURST_BOUND = 60;
  localparam int CORE_LATENCY = 11;
  localparam int CLUSTER_LATENCY = 26;

  // Cycles from the previous load to the latest load of a commit
  localparam int COMMIT_BOUND = 26;

  // Coefficient sets that one test commits in turn
  localparam int N_GEN = 3;

  // Retention figures of the specification
  localparam int CLUSTER_RET_LATENCY = 31;
  localparam int COMMIT_RET_BOUND = 31;
  localparam int BURST_RET_CYCLES = 63;

  // Client share: a request held 8 cycles goes ahead of new chains, and waits
  // then at most 9 cycles for a slot that no chain pass takes, plus 5 when the
  // other client is served first
  localparam int CLIENT_WAIT = 8;
  localparam int CLIENT_BOUND = CLIENT_WAIT + 9 + 5;

  // A client takes at most one slot from a burst in every CLIENT_WAIT + 1
  // cycles, and the budget allows 8 cycles per client over the bursts alone
  localparam int BURST_EST = BURST_BOUND + 8;
  localparam int BURST_BOTH = BURST_BOUND + 16;
  localparam int BURST_EST_R = BURST_RET_CYCLES + 8;
  localparam int BURST_BOTH_R = BURST_RET_CYCLES + 16;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================
  logic                                     clk;
  logic                                     rst_n;
  be_coef_t [  N_BE_KIND-1:0]               shadow;
  logic                                     commit;
  logic                                     committed;
  logic     [  N_BE_KIND-1:0][FACTOR_W-1:0] factor;
  logic     [  N_CLUSTER-1:0][ DIRTY_W-1:0] dirty;
  logic                                     req;
  logic     [      CTX_W-1:0]               req_ctx;
  logic                                     req_ret;
  logic     [      DUR_W-1:0]               res_tx;
  logic     [      DUR_W-1:0]               res_tbe_ret;
  logic     [      DUR_W-1:0]               core_tx;
  logic                                     res_valid;
  logic     [      CTX_W-1:0]               res_ctx;
  logic     [      DUR_W-1:0]               res_tbe;
  logic     [      DUR_W-1:0]               res_fallback;
  logic     [N_DP_CLIENT-1:0]               dp_req;
  dp_op_t   [N_DP_CLIENT-1:0]               dp_op;
  logic     [N_DP_CLIENT-1:0]               dp_gnt;
  logic     [N_DP_CLIENT-1:0]               dp_res_valid;
  logic     [     DP_R_W-1:0]               dp_res;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pnc_breakeven u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_be_shadow      (shadow),
      .i_be_commit      (commit),
      .o_be_committed   (committed),
      .i_fallback_factor(factor),
      .i_l2_dirty       (dirty),
      .i_req            (req),
      .i_req_ctx        (req_ctx),
      .i_req_ret        (req_ret),
      .o_res_valid      (res_valid),
      .o_res_ctx        (res_ctx),
      .o_res_tbe        (res_tbe),
      .o_res_fallback   (res_fallback),
      .o_res_tx         (res_tx),
      .o_res_tbe_ret    (res_tbe_ret),
      .o_core_tx        (core_tx),
      .i_dp_req         (dp_req),
      .i_dp_op          (dp_op),
      .o_dp_gnt         (dp_gnt),
      .o_dp_res_valid   (dp_res_valid),
      .o_dp_res         (dp_res)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int                cyc;
  int                n_pass;
  int                n_fail;
  int                n_reports;
  string             test_name;
  logic  [     31:0] rng_state;

  // Mirror comparison is suspended while the reset is asserted, and while
  // retention requests run, which the mirror does not know
  logic              mirror_on;
  logic              mirror_off;

  // Observations of the current test
  int                res_count;
  int                res_cycle             [      N_CTX];
  int                res_seen              [      N_CTX];
  logic  [DUR_W-1:0] res_tbe_of            [      N_CTX];
  logic  [DUR_W-1:0] res_fb_of             [      N_CTX];
  logic  [DUR_W-1:0] res_tx_of             [      N_CTX];
  logic  [DUR_W-1:0] res_tbe_ret_of        [      N_CTX];
  int                res_gen_of            [      N_CTX];
  int                req_cycle             [      N_CTX];
  int                commit_first_cycle;
  int                commit_pulse_cycle;
  int                load_q                [$];
  int                commit_start_q        [$];
  int                res_ctx_q             [$];
  int                res_cycle_q           [$];
  int                gnt_cycle_q           [$];
  int                gnt_client_q          [$];
  int                bank_old_late;
  int                bank_start_in_load;
  int                bank_on_set           [N_GEN];
  logic [DUR_W-1:0]  core_tx_q;
  logic [DUR_W-1:0]  core_tx_load_q        [$];
  logic [DUR_W-1:0]  core_tx_pulse_q       [$];
  logic              waiting_q;
  int                last_res_cycle;
  int                last_res_ctx;
  logic              gnt_seen              [N_DP_CLIENT];
  int                client_ops;

  // Random client traffic, or requests in every cycle from the clients of
  // clients_full
  logic              clients_on;
  logic  [N_DP_CLIENT-1:0] clients_full;
  int                client_held           [N_DP_CLIENT];
  int                client_worst          [N_DP_CLIENT];
  int                client_grants         [N_DP_CLIENT];
  int                cov_client_urgent;

  // Coverage of the mirror
  int                cov_merge;
  int                cov_rerequest;
  int                cov_commit_in_flight;
  int                cov_commit_held;
  int                cov_start_in_load;
  int                cov_client_under_load;
  int                cov_factor_zero;
  int                cov_tbe_sat;
  int                cov_fb_sat;

  // Results checked as they arrive against the set of their bank: set n is
  // the one in force after the n-th load of the test, and a chain runs on
  // the set of the last load before its start cycle
  logic              bank_check;
  be_coef_t          gen_core              [N_GEN];
  be_coef_t          gen_l2                [N_GEN];
  int                gen_count;
  logic              chain_ret             [      N_CTX];

  // Request order of a burst
  int                order                 [      N_CTX];

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_below(input int n);
    return int'(rand32() % 32'(n));
  endfunction

  task automatic pass_check();
    n_pass = n_pass + 1;
  endtask

  task automatic fail_check(input string what);
    n_fail = n_fail + 1;
    if (n_reports < MAX_REPORTS) $display("FAIL [%s] cycle %0d: %s", test_name, cyc, what);
    n_reports = n_reports + 1;
  endtask

  task automatic check_eq(input string what, input longint unsigned expected,
                          input longint unsigned seen);
    if (expected == seen) pass_check();
    else fail_check($sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endtask

  function automatic string coef_str(input be_coef_t c);
    return $sformatf(
        "e_fixed=%0h e_line=%0h recip=%0h c_line=%0h k_tick=%0h t_restore=%0h",
        c.e_fixed,
        c.e_line,
        c.recip,
        c.c_line,
        c.k_tick,
        c.t_restore
    );
  endfunction

  // ===========================================================================
  // Cycle mirror: the model sees the inputs of every cycle and must produce
  // the same outputs as the unit in that cycle.
  // ===========================================================================
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      n_fail = n_fail + 1;
      $display("FAIL watchdog expired in test %s", test_name);
      $display("RESULT breakeven: %0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end
    if (!rst_n) begin
      bs_reset();
      for (int k = 0; k < N_DP_CLIENT; k++) client_held[k] = 0;
      waiting_q = 1'b0;
      if (mirror_on && (res_valid || dp_res_valid != '0 || committed))
        fail_check("output strobe during reset");
    end else begin
      if (req && bs_pending[req_ctx]) cov_merge = cov_merge + 1;
      if (req && !bs_pending[req_ctx] && bs_inflight[req_ctx]) cov_rerequest = cov_rerequest + 1;
      if (commit && !committed && bs_busy()) cov_commit_in_flight = cov_commit_in_flight + 1;
      if (commit && !committed && waiting_q) cov_commit_held = cov_commit_held + 1;
      bs_step(req, int'(req_ctx), commit, shadow[0], shadow[1], dirty, factor, dp_req, dp_op[0],
              dp_op[1]);
      if (!mirror_off) mirror_compare();
      observe();
      if (bs_dp_gnt != '0 && bs_busy()) cov_client_under_load = cov_client_under_load + 1;
      if (bs_res_valid && factor[mdl_ctx_kind(bs_res_ctx)] == '0)
        cov_factor_zero = cov_factor_zero + 1;
      if (bs_res_valid && bs_res_tbe == WAIT_INF) cov_tbe_sat = cov_tbe_sat + 1;
      if (bs_res_valid && bs_res_tbe != WAIT_INF && bs_res_fallback == WAIT_INF)
        cov_fb_sat = cov_fb_sat + 1;
    end
  end

  task automatic mirror_compare();
    if (bs_res_valid || res_valid) begin
      if (bs_res_valid !== res_valid || bs_res_ctx != int'(res_ctx) || bs_res_tbe !== res_tbe
          || bs_res_fallback !== res_fallback)
        fail_check($sformatf(
                   {
                     "result: expected valid=%0b ctx=%0d tbe=%0d fallback=%0d, ",
                     "seen valid=%0b ctx=%0d tbe=%0d fallback=%0d (dirty sample %0d, ",
                     "factor %0h, set %0d)"
                   },
                   bs_res_valid,
                   bs_res_ctx,
                   bs_res_tbe,
                   bs_res_fallback,
                   res_valid,
                   res_ctx,
                   res_tbe,
                   res_fallback,
                   bs_dirty[bs_res_ctx],
                   factor,
                   bs_res_gen
                   ));
      else pass_check();
    end
    if (bs_committed_out || committed) begin
      if (bs_committed_out !== committed)
        fail_check($sformatf("commit pulse: expected %0b, seen %0b", bs_committed_out, committed));
      else pass_check();
    end
    if (bs_dp_gnt != '0 || dp_gnt != '0) begin
      if (bs_dp_gnt !== dp_gnt)
        fail_check($sformatf(
                   "client grant: expected %b, seen %b (requests %b)", bs_dp_gnt, dp_gnt, dp_req));
      else pass_check();
    end
    if (bs_dp_res_valid != '0 || dp_res_valid != '0) begin
      if (bs_dp_res_valid !== dp_res_valid || bs_dp_res !== dp_res)
        fail_check($sformatf(
                   "client result: expected valid=%b res=%0h, seen valid=%b res=%0h",
                   bs_dp_res_valid,
                   bs_dp_res,
                   dp_res_valid,
                   dp_res
                   ));
      else pass_check();
    end
    if (dp_gnt == 2'b11) fail_check("two client grants in one cycle");
  endtask

  task automatic observe();
    if (req) req_cycle[req_ctx] = cyc;
    if (res_valid) begin
      res_count = res_count + 1;
      res_seen[res_ctx] = res_seen[res_ctx] + 1;
      res_cycle[res_ctx] = cyc;
      res_tbe_of[res_ctx] = res_tbe;
      res_fb_of[res_ctx] = res_fallback;
      res_tx_of[res_ctx] = res_tx;
      res_tbe_ret_of[res_ctx] = res_tbe_ret;
      res_gen_of[res_ctx] = bs_res_gen;
      last_res_ctx = int'(res_ctx);
      last_res_cycle = cyc;
    end
    if (commit && !committed && commit_first_cycle < 0) commit_first_cycle = cyc;
    if (committed && commit_pulse_cycle < 0) commit_pulse_cycle = cyc;
    if (commit && !committed && !waiting_q) commit_start_q.push_back(cyc);
    if (committed) begin
      load_q.push_back(cyc - 1);
      core_tx_load_q.push_back(core_tx_q);
      core_tx_pulse_q.push_back(core_tx);
    end
    if (res_valid) begin
      res_ctx_q.push_back(int'(res_ctx));
      res_cycle_q.push_back(cyc);
      if (bank_check) check_bank_result(int'(res_ctx));
    end
    waiting_q = commit && !committed;
    core_tx_q = core_tx;
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      if (dp_gnt[k]) begin
        gnt_cycle_q.push_back(cyc);
        gnt_client_q.push_back(k);
      end
      gnt_seen[k] = dp_gnt[k];
      if (dp_gnt[k]) client_ops = client_ops + 1;
      if (dp_gnt[k] && client_held[k] >= CLIENT_WAIT) cov_client_urgent = cov_client_urgent + 1;
      if (dp_req[k] && client_held[k] > client_worst[k]) client_worst[k] = client_held[k];
      if (dp_gnt[k]) client_grants[k] = client_grants[k] + 1;
      client_held[k] = (dp_req[k] && !dp_gnt[k]) ? client_held[k] + 1 : 0;
    end
  endtask

  // ===========================================================================
  // Stimulus helpers; every input changes at the falling edge
  // ===========================================================================
  task automatic tick();
    @(negedge clk);
    req = 1'b0;
    req_ret = 1'b0;
    if (committed) commit = 1'b0;
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      if (gnt_seen[k] || !dp_req[k]) begin
        dp_req[k] = clients_full[k] || (clients_on && (rand_below(3) != 0));
        dp_op[k]  = random_op();
      end
    end
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  function automatic dp_op_t random_op();
    dp_op_t op;
    op.a = (rand_below(4) == 0) ? '1 : DP_A_W'(rand32());
    op.b = (rand_below(4) == 0) ? '1 : DP_B_W'(rand32());
    op.shift = DP_SHIFT_W'(rand32());
    op.c = (rand_below(4) == 0) ? '1 : rand32();
    return op;
  endfunction

  task automatic clear_observations();
    for (int x = 0; x < N_CTX; x++) begin
      res_seen[x]  = 0;
      res_cycle[x] = -1;
      req_cycle[x] = -1;
    end
    res_count = 0;
    commit_first_cycle = -1;
    commit_pulse_cycle = -1;
    load_q.delete();
    commit_start_q.delete();
    res_ctx_q.delete();
    res_cycle_q.delete();
    core_tx_load_q.delete();
    core_tx_pulse_q.delete();
    gnt_cycle_q.delete();
    gnt_client_q.delete();
    bank_old_late = 0;
    bank_start_in_load = 0;
    bank_on_set = '{0, 0, 0};
    last_res_cycle = -1;
    client_ops = 0;
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      client_worst[k]  = 0;
      client_grants[k] = 0;
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    ticks(4);
    clear_observations();
    rst_n = 1'b1;
    tick();
  endtask

  // Loads both sets through the shadow and waits for the commit pulse
  task automatic commit_sets(input be_coef_t core_set, input be_coef_t l2_set);
    int limit;
    shadow[0] = core_set;
    shadow[1] = l2_set;
    commit = 1'b1;
    limit = 0;
    do begin
      tick();
      limit = limit + 1;
    end while (commit && limit < 100);
    if (commit) fail_check("commit never completed");
    tick();
  endtask

  task automatic request(input int ctx);
    req = 1'b1;
    req_ctx = CTX_W'(ctx);
  endtask

  // Waits until the unit has no work left
  task automatic drain();
    ticks(60);
  endtask

  // One request into an idle unit: checks the value against the closed form
  // and the latency against the specification's figure.
  task automatic single(input int ctx, input be_coef_t core_set, input be_coef_t l2_set,
                        input string label);
    be_coef_t               coef;
    logic     [DIRTY_W-1:0] d;
    logic     [  DUR_W-1:0] tbe;
    logic     [  DUR_W-1:0] fb;
    clear_observations();
    request(ctx);
    coef = (ctx >= N_CORE) ? l2_set : core_set;
    d = mdl_ctx_dirty(ctx, dirty);
    tbe = mdl_be_tbe(coef, d);
    fb = mdl_be_fallback(tbe, factor[mdl_ctx_kind(ctx)]);
    ticks(ctx >= N_CORE ? CLUSTER_LATENCY + 2 : CORE_LATENCY + 2);
    if (res_seen[ctx] != 1) begin
      fail_check($sformatf("%s ctx %0d: %0d results, expected 1", label, ctx, res_seen[ctx]));
      return;
    end
    check_eq($sformatf("%s ctx %0d d=%0d factor=%0h %s: T_be", label, ctx, d, factor, coef_str(coef)
             ), tbe, res_tbe_of[ctx]);
    check_eq($sformatf(
             "%s ctx %0d d=%0d factor=%0h %s: fallback", label, ctx, d, factor, coef_str(coef)), fb,
             res_fb_of[ctx]);
    check_eq($sformatf("%s ctx %0d latency", label, ctx),
             ctx >= N_CORE ? CLUSTER_LATENCY : CORE_LATENCY, res_cycle[ctx] - req_cycle[ctx]);
  endtask

  function automatic be_coef_t random_set();
    be_coef_t c;
    c.e_fixed = (rand_below(5) == 0) ? '1 : E_FIXED_W'(rand32() >> rand_below(24));
    c.e_line = (rand_below(5) == 0) ? '1 : E_LINE_W'(rand32() >> rand_below(16));
    c.recip = (rand_below(5) == 0) ? '1 : RECIP_W'(rand32() >> rand_below(16));
    c.c_line = (rand_below(5) == 0) ? '1 : C_LINE_W'(rand32() >> rand_below(8));
    c.k_tick = (rand_below(5) == 0) ? '1 : K_TICK_W'(rand32() >> rand_below(16));
    c.t_restore = (rand_below(5) == 0) ? '1 : DUR_W'(rand32() >> rand_below(16));
    return c;
  endfunction

  function automatic logic [DIRTY_W-1:0] random_dirty();
    case (rand_below(
        6
    ))
      0: return '0;
      1: return 17'd1;
      2: return 17'd65536;
      3: return '1;
      default: return DIRTY_W'(rand32() >> rand_below(17));
    endcase
  endfunction

  // Field f (0 to 5) of a set forced to zero or its maximum
  function automatic be_coef_t with_field(input be_coef_t c, input int f, input logic max);
    case (f)
      0: c.e_fixed = max ? '1 : '0;
      1: c.e_line = max ? '1 : '0;
      2: c.recip = max ? '1 : '0;
      3: c.c_line = max ? '1 : '0;
      4: c.k_tick = max ? '1 : '0;
      default: c.t_restore = max ? '1 : '0;
    endcase
    return c;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  // The first cycle after reset loads the shadow sets without a commit pulse
  task automatic test_reset_sets();
    test_name = "reset_sets";
    shadow[0] = mdl_example_core_set();
    shadow[1] = mdl_example_l2_set();
    do_reset();
    check_eq("commit pulses after reset", 0, commit_pulse_cycle + 1);
    shadow = '0;
    dirty  = {N_CLUSTER{17'd1000}};
    factor = {N_BE_KIND{8'h20}};
    single(3, mdl_example_core_set(), mdl_example_l2_set(), "shadow sets loaded by reset");
    single(17, mdl_example_core_set(), mdl_example_l2_set(), "shadow sets loaded by reset");
    factor = {N_BE_KIND{8'h00}};
    single(5, mdl_example_core_set(), mdl_example_l2_set(),
           "shadow sets loaded by reset, factor 0");
    commit_sets('0, '0);
    factor = {N_BE_KIND{8'h20}};
    single(3, '0, '0, "zero sets");
    single(17, '0, '0, "zero sets");
    factor = {N_BE_KIND{8'h00}};
    single(5, '0, '0, "zero sets, factor 0");
    drain();
  endtask

  task automatic test_corners();
    logic [DIRTY_W-1:0] corner_dirty[5];
    corner_dirty[0] = 17'd0;
    corner_dirty[1] = 17'd1;
    corner_dirty[2] = 17'd65536;
    corner_dirty[3] = 17'd131071;
    corner_dirty[4] = 17'd40000;
    test_name = "field_corners";
    factor = {N_BE_KIND{8'h20}};
    for (int f = 0; f < 6; f++) begin
      for (int m = 0; m < 2; m++) begin
        be_coef_t core_set;
        be_coef_t l2_set;
        core_set = with_field(mdl_example_core_set(), f, logic'(m));
        l2_set   = with_field(mdl_example_l2_set(), f, logic'(m));
        commit_sets(core_set, l2_set);
        for (int di = 0; di < 5; di++) begin
          dirty = {N_CLUSTER{corner_dirty[di]}};
          dirty[1] = corner_dirty[(di+1)%5];
          single(16 + rand_below(N_CLUSTER), core_set, l2_set, $sformatf(
                 "field %0d %s", f, m ? "max" : "zero"));
        end
        single(rand_below(N_CORE), core_set, l2_set, $sformatf("field %0d %s", f, m ? "max" : "zero"
               ));
      end
    end
  endtask

  task automatic test_saturation();
    be_coef_t c;
    test_name = "saturation";
    factor = {N_BE_KIND{8'h10}};

    // Energy term alone, above and below the limit
    c = '0;
    c.e_fixed = '1;
    c.recip = '1;
    commit_sets(c, c);
    single(2, c, c, "energy term alone saturates");
    dirty = {N_CLUSTER{'1}};
    c = '0;
    c.e_line = '1;
    c.recip = '1;
    commit_sets(c, c);
    single(18, c, c, "dirty energy term alone saturates");

    // Flush term at its largest value, which stays below the limit
    c = '0;
    c.c_line = '1;
    c.k_tick = '1;
    commit_sets(c, c);
    single(19, c, c, "largest flush term");

    // Restore term at the limit and one past it
    c = '0;
    c.t_restore = '1;
    commit_sets(c, c);
    single(7, c, c, "restore at 65535");
    c.e_fixed = 24'd1;
    c.recip   = '1;
    commit_sets(c, c);
    single(8, c, c, "restore 65535 plus energy below one tick");
    c.e_fixed = 24'd2;
    commit_sets(c, c);
    single(8, c, c, "restore 65535 plus one tick");

    // Sums at 65534, 65535 and 65536 from the three terms together
    for (int target = 65534; target <= 65536; target++) begin
      c = '0;
      c.e_fixed = 24'd1000 << 16 >> 16;
      c.recip = 16'h8000;
      c.c_line = 8'h10;
      c.k_tick = 16'h1000;
      dirty = {N_CLUSTER{17'd65536}};
      c.t_restore = DUR_W'(target - int'(mdl_be_raw(c, 17'd65536)));
      commit_sets(c, c);
      check_eq($sformatf("sum construction for %0d", target), longint'(target), mdl_be_raw(
               c, 17'd65536));
      single(16, c, c, $sformatf("three terms summing to %0d", target));
    end

    // Fallback product at and past the limit
    c = '0;
    c.t_restore = 16'd4112;
    commit_sets(c, c);
    factor = {N_BE_KIND{8'hFF}};
    single(1, c, c, "fallback 4112 x 15.9375 saturates");
    c.t_restore = 16'd4096;
    commit_sets(c, c);
    factor = {N_BE_KIND{8'hFF}};
    single(1, c, c, "fallback 4096 x 15.9375 below limit");
    c.t_restore = 16'd32768;
    commit_sets(c, c);
    factor = {N_BE_KIND{8'h20}};
    single(1, c, c, "fallback 32768 x 2 saturates");
    c.t_restore = 16'd32767;
    commit_sets(c, c);
    single(1, c, c, "fallback 32767 x 2 below limit");
    factor = {N_BE_KIND{8'h20}};
  endtask

  task automatic test_factor();
    logic [FACTOR_W-1:0] factors[6];
    factors[0] = 8'h00;
    factors[1] = 8'h01;
    factors[2] = 8'h08;
    factors[3] = 8'h10;
    factors[4] = 8'h35;
    factors[5] = 8'hFF;
    test_name  = "factor";
    commit_sets(mdl_example_core_set(), mdl_example_l2_set());
    dirty = {N_CLUSTER{17'd20000}};
    for (int i = 0; i < 6; i++) begin
      factor = {N_BE_KIND{factors[i]}};
      single(rand_below(N_CORE), mdl_example_core_set(), mdl_example_l2_set(), $sformatf(
             "factor %0h", factors[i]));
      single(16 + rand_below(N_CLUSTER), mdl_example_core_set(), mdl_example_l2_set(), $sformatf(
             "factor %0h", factors[i]));
    end

    // Each kind reads its own factor
    for (int i = 0; i < 6; i++) begin
      factor[0] = factors[i];
      factor[1] = factors[5-i];
      single(rand_below(N_CORE), mdl_example_core_set(), mdl_example_l2_set(), $sformatf(
             "core factor %0h, L2 factor %0h", factors[i], factors[5-i]));
      single(16 + rand_below(N_CLUSTER), mdl_example_core_set(), mdl_example_l2_set(), $sformatf(
             "core factor %0h, L2 factor %0h", factors[i], factors[5-i]));
    end
    factor = {N_BE_KIND{8'h20}};
  endtask

  // Core and cluster contexts read different sets, and cores ignore the dirty count
  task automatic test_kind();
    be_coef_t core_set;
    be_coef_t l2_set;
    test_name = "core_vs_l2";
    core_set = mdl_example_core_set();
    l2_set = mdl_example_l2_set();
    l2_set.t_restore = 16'd500;
    commit_sets(core_set, l2_set);
    dirty[0] = 17'd100;
    dirty[1] = 17'd30000;
    dirty[2] = 17'd65536;
    dirty[3] = 17'd131071;
    for (int x = 0; x < N_CTX; x++) single(x, core_set, l2_set, "kind selection");
    check(mdl_be_tbe(core_set, 0) != mdl_be_tbe(l2_set, 0), "core and L2 sets differ");
  endtask

  task automatic check(input logic ok, input string what);
    if (ok) pass_check();
    else fail_check(what);
  endtask

  // Burst of the 20 contexts in 20 cycles: latency bound and values
  task automatic burst(input string label);
    int first;
    clear_observations();
    for (int i = 0; i < N_CTX; i++) begin
      request(order[i]);
      tick();
      if (i == 0) first = req_cycle[order[0]];
    end
    ticks(70);
    check_eq($sformatf("%s: results", label), N_CTX, res_count);
    for (int x = 0; x < N_CTX; x++) begin
      be_coef_t coef;
      coef = (x >= N_CORE) ? mdl_example_l2_set() : mdl_example_core_set();
      check_eq($sformatf("%s ctx %0d: one result", label, x), 1, res_seen[x]);
      check_eq($sformatf("%s ctx %0d: T_be", label, x), mdl_be_tbe(coef, mdl_ctx_dirty(x, dirty)),
               res_tbe_of[x]);
    end
    check(last_res_cycle - first <= BURST_BOUND, $sformatf(
          "%s: last result %0d cycles after first request, bound %0d",
          label,
          last_res_cycle - first,
          BURST_BOUND
          ));
    $display("MEASURE breakeven burst %s: last result %0d cycles after first request", label,
             last_res_cycle - first);
  endtask

  task automatic test_burst();
    test_name = "burst";
    commit_sets(mdl_example_core_set(), mdl_example_l2_set());
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    for (int i = 0; i < N_CTX; i++) order[i] = i;
    burst("ascending");
    for (int i = 0; i < N_CTX; i++) order[i] = N_CTX - 1 - i;
    burst("descending");
    for (int i = 0; i < N_CTX; i++) order[i] = (i < N_CLUSTER) ? N_CORE + i : i - N_CLUSTER;
    burst("clusters first");
    order = '{7, 1, 13, 16, 10, 9, 12, 6, 14, 4, 11, 15, 3, 5, 18, 2, 19, 17, 8, 0};
    burst("slowest known order");
    for (int r = 0; r < 8; r++) begin
      for (int i = 0; i < N_CTX; i++) order[i] = i;
      for (int i = N_CTX - 1; i > 0; i--) begin
        int j;
        int t;
        j = rand_below(i + 1);
        t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      burst($sformatf("shuffle %0d", r));
    end
  endtask

  // Commits that meet bursts: every result from the set of its bank, and
  // every commit loaded in its first cycle
  task automatic test_commit_burst();
    be_coef_t old_core;
    be_coef_t old_l2;
    be_coef_t new_core;
    be_coef_t new_l2;
    test_name = "commit_in_burst";
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    old_core = mdl_example_core_set();
    old_l2 = mdl_example_l2_set();
    new_core = old_core;
    new_l2 = old_l2;
    new_core.e_fixed = 24'h001234;
    new_core.recip = 16'h0321;
    new_core.t_restore = 16'd9;
    new_l2.e_fixed = 24'h006000;
    new_l2.e_line = 16'h0230;
    new_l2.recip = 16'h0170;
    new_l2.c_line = 8'h28;
    new_l2.k_tick = 16'h6000;
    new_l2.t_restore = 16'd33;
    for (int offset = -2; offset < 34; offset += 3) begin
      int first;
      be_coef_t a_core;
      be_coef_t a_l2;
      be_coef_t b_core;
      be_coef_t b_l2;
      a_core = (offset % 2 == 0) ? old_core : new_core;
      a_l2   = (offset % 2 == 0) ? old_l2 : new_l2;
      b_core = (offset % 2 == 0) ? new_core : old_core;
      b_l2   = (offset % 2 == 0) ? new_l2 : old_l2;
      commit_sets(a_core, a_l2);
      clear_observations();
      bank_start(1'b0, 1'b0);
      bank_add(a_core, a_l2);
      bank_add(b_core, b_l2);
      shadow[0] = b_core;
      shadow[1] = b_l2;
      for (int i = 0; i < N_CTX + 14; i++) begin
        if (i == offset + 2) commit = 1'b1;
        if (i < N_CTX) request((i * 7) % N_CTX);
        else if (i % 3 == 0) request(rand_below(N_CTX));
        tick();
        if (i == 0) first = cyc - 1;
      end
      ticks(80);
      bank_check = 1'b0;
      for (int x = 0; x < N_CTX; x++) begin
        logic [DUR_W-1:0] tbe_a;
        logic [DUR_W-1:0] tbe_b;
        tbe_a = mdl_be_tbe(x >= N_CORE ? a_l2 : a_core, mdl_ctx_dirty(x, dirty));
        tbe_b = mdl_be_tbe(x >= N_CORE ? b_l2 : b_core, mdl_ctx_dirty(x, dirty));
        check(tbe_a != tbe_b, $sformatf("offset %0d ctx %0d: sets distinguishable", offset, x));
        check(res_seen[x] >= 1, $sformatf("offset %0d ctx %0d: result delivered", offset, x));
      end
      check_loads($sformatf("offset %0d", offset), 1, COMMIT_BOUND);
      check_eq($sformatf("offset %0d: load in the first cycle of the commit", offset),
               commit_first_cycle + 1, commit_pulse_cycle);
    end
  endtask

  // Random coefficient sets, dirty counts, factors, requests, commits and clients
  task automatic test_random(input int cycles);
    test_name  = "random";
    clients_on = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (rand_below(4) == 0) dirty[rand_below(N_CLUSTER)] = random_dirty();
      if (rand_below(64) == 0)
        factor[rand_below(N_BE_KIND)] = (rand_below(4) == 0) ? 8'h00 : FACTOR_W'(rand32());
      if (!commit && rand_below(150) == 0) begin
        shadow[0] = random_set();
        shadow[1] = random_set();
        commit = 1'b1;
      end
      if (rand_below(3) == 0) request(rand_below(N_CTX));
      tick();
    end
    clients_on = 1'b0;
    drain();
  endtask

  // Client operations alone, then under break-even load
  task automatic test_clients();
    test_name = "clients";
    clear_observations();
    clients_on = 1'b1;
    ticks(200);
    clients_on = 1'b0;
    ticks(10);
    check(client_ops > 100, $sformatf("client operations granted on an idle unit: %0d", client_ops
          ));
  endtask

  // Reset in the middle of traffic: nothing in flight comes out afterwards,
  // and a request in the first cycle after reset uses the shadow sets of that cycle
  task automatic test_reset_traffic();
    be_coef_t other;
    test_name = "reset_in_traffic";
    other = mdl_example_core_set();
    other.t_restore = 16'd123;
    for (int k = 0; k < 2; k++) begin
      commit_sets(mdl_example_core_set(), mdl_example_l2_set());
      clients_on = 1'b1;
      for (int i = 0; i < N_CTX; i++) begin
        request(i);
        tick();
      end
      ticks(7);
      rst_n = 1'b0;
      tick();
      mirror_on = 1'b1;
      ticks(3);
      clients_on = 1'b0;
      shadow[0] = other;
      rst_n = 1'b1;
      clear_observations();
      request(4);
      tick();
      shadow[0] = mdl_example_core_set();
      commit = logic'(k);
      ticks(40);
      check_eq($sformatf("results after reset in traffic, commit %0d", k), 1, res_count);

      // The chain starts in the load cycle of the commit, so it runs on the
      // sets loaded at reset
      check_eq($sformatf("request in the first cycle after reset, commit in the second %0d: T_be", k
               ), mdl_be_tbe(other, '0), res_tbe_of[4]);
      check_eq($sformatf("commit pulse after reset, commit %0d", k), k, commit_pulse_cycle >= 0);
      request(6);
      tick();
      ticks(CORE_LATENCY + 2);
      check_eq($sformatf("request after the commit pulse, commit %0d: T_be", k), mdl_be_tbe(
               (k == 1) ? mdl_example_core_set() : other, '0), res_tbe_of[6]);
    end
    commit_sets(mdl_example_core_set(), mdl_example_l2_set());
  endtask

  // ===========================================================================
  // Retention requests
  // ===========================================================================
  // The mirror runs chains without retention only, so these tests check every
  // result against the closed forms of the result definition instead.
  function automatic logic [DUR_W-1:0] sat16(input longint unsigned value);
    return (value > 64'd65535) ? 16'hFFFF : DUR_W'(value);
  endfunction

  function automatic logic [DUR_W-1:0] ret_fallback(input be_coef_t c,
                                                    input logic [FACTOR_W-1:0] f);
    if (f == '0) return WAIT_INF;
    return sat16((longint'(c.t_be_ret) * longint'(f)) >> 4);
  endfunction

  function automatic logic [DUR_W-1:0] ret_tx(input int ctx, input be_coef_t c,
                                              input logic [DIRTY_W-1:0] d);
    if (ctx < N_CORE) return c.x_fixed;
    return sat16(((longint'(d) * longint'(c.x_line)) >> 16) + longint'(c.x_fixed));
  endfunction

  function automatic be_coef_t with_ret(input be_coef_t c, input logic [DUR_W-1:0] t_be_ret,
                                        input logic [DUR_W-1:0] x_fixed,
                                        input logic [DUR_W-1:0] x_line);
    c.t_be_ret = t_be_ret;
    c.x_fixed  = x_fixed;
    c.x_line   = x_line;
    return c;
  endfunction

  function automatic logic [DUR_W-1:0] random_dur();
    return (rand_below(5) == 0) ? '1 : DUR_W'(rand32() >> rand_below(16));
  endfunction

  function automatic be_coef_t random_ret_set();
    return with_ret(random_set(), random_dur(), random_dur(), random_dur());
  endfunction

  task automatic request_ret(input int ctx, input logic ret);
    req = 1'b1;
    req_ctx = CTX_W'(ctx);
    req_ret = ret;
  endtask

  // The last result of ctx against its set, dirty sample and R enable
  task automatic check_result(input string label, input int ctx, input be_coef_t coef,
                              input logic [DIRTY_W-1:0] d, input logic ret);
    logic [   DUR_W-1:0] tbe;
    logic [   DUR_W-1:0] fb;
    logic [FACTOR_W-1:0] f;
    f   = factor[mdl_ctx_kind(ctx)];
    tbe = mdl_be_tbe(coef, d);
    fb  = ret ? ret_fallback(coef, f) : mdl_be_fallback(tbe, f);
    check_eq($sformatf("%s ctx %0d R %0b d=%0d: T_be", label, ctx, ret, d), tbe, res_tbe_of[ctx]);
    check_eq($sformatf("%s ctx %0d R %0b d=%0d factor=%0h t_be_ret=%0d: fallback", label, ctx, ret,
                       d, f, coef.t_be_ret), fb, res_fb_of[ctx]);
    check_eq($sformatf("%s ctx %0d R %0b: T_be_ret", label, ctx, ret), coef.t_be_ret,
             res_tbe_ret_of[ctx]);
    check_eq($sformatf("%s ctx %0d R %0b d=%0d x_fixed=%0d x_line=%0h: T_x", label, ctx, ret, d,
                       coef.x_fixed, coef.x_line),
             (ret || ctx < N_CORE) ? ret_tx(ctx, coef, d) : WAIT_INF, res_tx_of[ctx]);
  endtask

  function automatic int chain_latency(input int ctx, input logic ret);
    if (ctx < N_CORE) return CORE_LATENCY;
    return ret ? CLUSTER_RET_LATENCY : CLUSTER_LATENCY;
  endfunction

  // ===========================================================================
  // Coefficient banks
  // ===========================================================================
  // Cycles from a chain's start to its result. A chain never waits between
  // passes, so its start cycle is its result cycle less this span.
  function automatic int chain_span(input int ctx, input logic ret);
    return chain_latency(ctx, ret) - 1;
  endfunction

  // Per-result set checks for the current test, with one R enable per kind
  task automatic bank_start(input logic core_ret, input logic l2_ret);
    gen_count = 0;
    for (int x = 0; x < N_CTX; x++) chain_ret[x] = (x >= N_CORE) ? l2_ret : core_ret;
    bank_check = 1'b1;
  endtask

  // Set in force after the next load of the test
  task automatic bank_add(input be_coef_t core_set, input be_coef_t l2_set);
    gen_core[gen_count] = core_set;
    gen_l2[gen_count]   = l2_set;
    gen_count           = gen_count + 1;
  endtask

  // Number of loads of the test before a cycle
  function automatic int loads_before(input int cycle);
    int n;
    n = 0;
    foreach (load_q[i]) if (load_q[i] < cycle) n = n + 1;
    return n;
  endfunction

  // The result of ctx in this cycle against the set of the last load before
  // its chain started
  task automatic check_bank_result(input int ctx);
    int start;
    int set;
    start = cyc - chain_span(ctx, chain_ret[ctx]);
    set   = loads_before(start);
    foreach (load_q[i]) if (load_q[i] == start) bank_start_in_load = bank_start_in_load + 1;
    if (set < loads_before(cyc + 1)) bank_old_late = bank_old_late + 1;
    if (set < N_GEN) bank_on_set[set] = bank_on_set[set] + 1;
    if (set >= gen_count) begin
      fail_check($sformatf("ctx %0d started in cycle %0d after %0d loads, only %0d sets", ctx, start,
                           set, gen_count));
      return;
    end
    check_result($sformatf("%s, chain started in cycle %0d on set %0d", test_name, start, set), ctx,
                 (ctx >= N_CORE) ? gen_l2[set] : gen_core[set], mdl_ctx_dirty(ctx, dirty),
                 chain_ret[ctx]);
  endtask

  // Every load of the test against the commit rule: commit n loads in its
  // first waiting cycle, or in the cycle after the last result of the chains
  // that started no later than load n - 1, whichever is later
  task automatic check_loads(input string label, input int count, input int bound);
    check_eq($sformatf("%s: loads", label), count, load_q.size());
    check_eq($sformatf("%s: commits", label), count, commit_start_q.size());
    for (int n = 0; n < load_q.size() && n < commit_start_q.size(); n++) begin
      int expected;
      expected = commit_start_q[n];
      if (n > 0) begin
        foreach (res_ctx_q[i]) begin
          int start;
          start = res_cycle_q[i] - chain_span(res_ctx_q[i], chain_ret[res_ctx_q[i]]);
          if (start <= load_q[n-1] && res_cycle_q[i] + 1 > expected) expected = res_cycle_q[i] + 1;
        end
        check(load_q[n] - load_q[n-1] <= bound, $sformatf(
              "%s: load %0d in cycle %0d, %0d cycles after the one before, bound %0d",
              label,
              n,
              load_q[n],
              load_q[n] - load_q[n-1],
              bound
              ));
      end
      check_eq($sformatf("%s: cycle of load %0d, commit from cycle %0d", label, n,
                         commit_start_q[n]), expected, load_q[n]);
      if (n + 1 < gen_count) begin
        be_coef_t set_load;
        be_coef_t set_pulse;
        set_load = gen_core[n];
        set_pulse = gen_core[n+1];
        check_eq($sformatf("%s: core T_x in load cycle %0d", label, n), set_load.x_fixed,
                 core_tx_load_q[n]);
        check_eq($sformatf("%s: core T_x in the pulse cycle of load %0d", label, n),
                 set_pulse.x_fixed, core_tx_pulse_q[n]);
      end
    end
  endtask

  // One request into an idle unit: values and latency
  task automatic single_ret(input int ctx, input logic ret, input be_coef_t core_set,
                            input be_coef_t l2_set, input string label);
    clear_observations();
    request_ret(ctx, ret);
    ticks(chain_latency(ctx, ret) + 2);
    if (res_seen[ctx] != 1) begin
      fail_check($sformatf("%s ctx %0d: %0d results, expected 1", label, ctx, res_seen[ctx]));
      return;
    end
    check_result(label, ctx, (ctx >= N_CORE) ? l2_set : core_set, mdl_ctx_dirty(ctx, dirty), ret);
    check_eq($sformatf("%s ctx %0d R %0b: latency", label, ctx, ret), chain_latency(ctx, ret),
             res_cycle[ctx] - req_cycle[ctx]);
  endtask

  task automatic test_ret_values();
    be_coef_t            core_set;
    be_coef_t            l2_set;
    logic [ DIRTY_W-1:0] corner_dirty [6];
    logic [   DUR_W-1:0] corner_value [4];
    logic [FACTOR_W-1:0] corner_factor[4];
    test_name        = "ret_values";
    mirror_off       = 1'b1;
    corner_dirty     = '{17'd0, 17'd1, 17'd40000, 17'd65535, 17'd65536, 17'd131071};
    corner_value     = '{16'd0, 16'd1, 16'h8000, 16'hFFFF};
    corner_factor    = '{8'h00, 8'h01, 8'h10, 8'hFF};
    core_set         = with_ret(mdl_example_core_set(), 16'd4, 16'd64, 16'h1234);
    l2_set           = with_ret(mdl_example_l2_set(), 16'd16, 16'd256, 16'd256);
    commit_sets(core_set, l2_set);
    check_eq("core T_x of the active set", core_set.x_fixed, core_tx);
    factor = {N_BE_KIND{8'h20}};

    // Each context with and without retention
    dirty  = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    for (int x = 0; x < N_CTX; x++) begin
      single_ret(x, 1'b1, core_set, l2_set, "each context");
      single_ret(x, 1'b0, core_set, l2_set, "each context");
    end

    // T_x corners of the slope, the fixed part and the dirty count
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        l2_set = with_ret(mdl_example_l2_set(), 16'd16, corner_value[i], corner_value[j]);
        commit_sets(core_set, l2_set);
        for (int di = 0; di < 6; di++) begin
          dirty = {N_CLUSTER{corner_dirty[di]}};
          single_ret(N_CORE + rand_below(N_CLUSTER), 1'b1, core_set, l2_set, "T_x corners");
        end
      end
    end

    // T_x sums at 65534, 65535 and 65536
    dirty = {N_CLUSTER{17'd100000}};
    for (int target = 65534; target <= 65536; target++) begin
      logic [DUR_W-1:0] slope_part;
      slope_part = DUR_W'((longint'(100000) * 64'h8000) >> 16);
      l2_set = with_ret(mdl_example_l2_set(), 16'd16, DUR_W'(target - int'(slope_part)), 16'h8000);
      commit_sets(core_set, l2_set);
      check_eq($sformatf("T_x construction for %0d", target), longint'(target),
               longint'(slope_part) + longint'(l2_set.x_fixed));
      single_ret(N_CORE + rand_below(N_CLUSTER), 1'b1, core_set, l2_set, $sformatf(
                 "T_x summing to %0d", target));
    end

    // Fallback from T_be_ret, with the limits of the product
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        factor   = {N_BE_KIND{corner_factor[j]}};
        core_set = with_ret(mdl_example_core_set(), corner_value[i], 16'd64, 16'd0);
        l2_set   = with_ret(mdl_example_l2_set(), corner_value[3-i], 16'd256, 16'd256);
        commit_sets(core_set, l2_set);
        single_ret(rand_below(N_CORE), 1'b1, core_set, l2_set, "fallback corners");
        single_ret(N_CORE + rand_below(N_CLUSTER), 1'b1, core_set, l2_set, "fallback corners");
      end
    end
    factor   = {N_BE_KIND{8'hFF}};
    core_set = with_ret(mdl_example_core_set(), 16'd4112, 16'd64, 16'd0);
    l2_set   = with_ret(mdl_example_l2_set(), 16'd4096, 16'd256, 16'd256);
    commit_sets(core_set, l2_set);
    single_ret(3, 1'b1, core_set, l2_set, "fallback 4112 x 15.9375 saturates");
    single_ret(18, 1'b1, core_set, l2_set, "fallback 4096 x 15.9375 below limit");

    // Each kind reads its own factor and its own T_be_ret
    factor[0] = 8'h30;
    factor[1] = 8'h08;
    core_set  = with_ret(mdl_example_core_set(), 16'd700, 16'd64, 16'd0);
    l2_set    = with_ret(mdl_example_l2_set(), 16'd900, 16'd256, 16'd256);
    commit_sets(core_set, l2_set);
    single_ret(9, 1'b1, core_set, l2_set, "kind factors");
    single_ret(19, 1'b1, core_set, l2_set, "kind factors");
    factor = {N_BE_KIND{8'h20}};
  endtask

  // The retention fields are committed with the rest of the sets
  task automatic test_ret_commit();
    be_coef_t old_core;
    be_coef_t old_l2;
    be_coef_t new_core;
    be_coef_t new_l2;
    test_name  = "ret_commit";
    mirror_off = 1'b1;
    dirty      = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    old_core   = with_ret(mdl_example_core_set(), 16'd4, 16'd64, 16'd0);
    old_l2     = with_ret(mdl_example_l2_set(), 16'd16, 16'd256, 16'd256);
    new_core   = with_ret(old_core, 16'd9, 16'd77, 16'd0);
    new_l2     = with_ret(old_l2, 16'd23, 16'd300, 16'd1000);
    commit_sets(old_core, old_l2);

    // Shadow changes alone do nothing until the commit
    shadow[0] = new_core;
    shadow[1] = new_l2;
    ticks(3);
    check_eq("core T_x before the commit", old_core.x_fixed, core_tx);
    single_ret(2, 1'b1, old_core, old_l2, "shadow written, not committed");
    single_ret(17, 1'b1, old_core, old_l2, "shadow written, not committed");
    commit_sets(new_core, new_l2);
    check_eq("core T_x after the commit", new_core.x_fixed, core_tx);
    single_ret(2, 1'b1, new_core, new_l2, "committed");
    single_ret(17, 1'b1, new_core, new_l2, "committed");

    // Commits that meet bursts of retention requests: each result from the
    // set of its bank, and every commit loaded in its first cycle
    for (int offset = -2; offset < 40; offset += 3) begin
      be_coef_t a_core;
      be_coef_t a_l2;
      be_coef_t b_core;
      be_coef_t b_l2;
      a_core = (offset % 2 == 0) ? old_core : new_core;
      a_l2   = (offset % 2 == 0) ? old_l2 : new_l2;
      b_core = (offset % 2 == 0) ? new_core : old_core;
      b_l2   = (offset % 2 == 0) ? new_l2 : old_l2;
      commit_sets(a_core, a_l2);
      clear_observations();
      bank_start(1'b1, 1'b1);
      bank_add(a_core, a_l2);
      bank_add(b_core, b_l2);
      shadow[0] = b_core;
      shadow[1] = b_l2;
      for (int i = 0; i < N_CTX + 20; i++) begin
        if (i == offset + 2) commit = 1'b1;
        if (i < N_CTX) request_ret((i * 7) % N_CTX, 1'b1);
        else if (i % 3 == 0) request_ret(rand_below(N_CTX), 1'b1);
        tick();
      end
      ticks(90);
      bank_check = 1'b0;
      for (int x = 0; x < N_CTX; x++) begin
        check(res_seen[x] >= 1, $sformatf("offset %0d ctx %0d: result delivered", offset, x));
      end
      check_loads($sformatf("offset %0d", offset), 1, COMMIT_RET_BOUND);
      check_eq($sformatf("offset %0d: load in the first cycle of the commit", offset),
               commit_first_cycle + 1, commit_pulse_cycle);
    end
  endtask

  be_coef_t burst_core_set;
  be_coef_t burst_l2_set;

  function automatic be_coef_t bs_active_set(input int x);
    return (x >= N_CORE) ? burst_l2_set : burst_core_set;
  endfunction

  // Burst of the 20 contexts in 20 cycles with the R enable per kind
  task automatic burst_ret(input string label, input logic core_ret, input logic l2_ret,
                           input int tail, input logic values, output int span);
    int first;
    clear_observations();
    for (int i = 0; i < N_CTX; i++) begin
      request_ret(order[i], (order[i] >= N_CORE) ? l2_ret : core_ret);
      tick();
      if (i == 0) first = req_cycle[order[0]];
    end
    ticks(tail);
    check_eq(label, N_CTX, res_count);
    for (int x = 0; x < N_CTX && values; x++) begin
      check_eq($sformatf("%s ctx %0d: one result", label, x), 1, res_seen[x]);
      check_result(label, x, bs_active_set(x), mdl_ctx_dirty(x, dirty),
                   (x >= N_CORE) ? l2_ret : core_ret);
    end
    span = last_res_cycle - first;
  endtask

  task automatic test_ret_burst();
    int span_none;
    int span_core;
    int span_l2;
    int span_all;
    test_name      = "ret_burst";
    mirror_off     = 1'b1;
    burst_core_set = with_ret(mdl_example_core_set(), 16'd4, 16'd64, 16'd0);
    burst_l2_set   = with_ret(mdl_example_l2_set(), 16'd16, 16'd256, 16'd256);
    commit_sets(burst_core_set, burst_l2_set);
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    for (int r = 0; r < 12; r++) begin
      string label;
      for (int i = 0; i < N_CTX; i++) order[i] = i;
      if (r == 1) for (int i = 0; i < N_CTX; i++) order[i] = N_CTX - 1 - i;
      if (r == 2)
        for (int i = 0; i < N_CTX; i++) order[i] = (i < N_CLUSTER) ? N_CORE + i : i - N_CLUSTER;
      if (r == 3) order = '{7, 1, 13, 16, 10, 9, 12, 6, 14, 4, 11, 15, 3, 5, 18, 2, 19, 17, 8, 0};
      if (r >= 4) begin
        for (int i = N_CTX - 1; i > 0; i--) begin
          int j;
          int t;
          j = rand_below(i + 1);
          t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
      end
      label = $sformatf("order %0d", r);
      burst_ret({label, ", no R"}, 1'b0, 1'b0, 75, 1'b1, span_none);
      burst_ret({label, ", R for cores"}, 1'b1, 1'b0, 75, 1'b1, span_core);
      burst_ret({label, ", R for L2s"}, 1'b0, 1'b1, 75, 1'b1, span_l2);
      burst_ret({label, ", R for both"}, 1'b1, 1'b1, 75, 1'b1, span_all);
      check_eq($sformatf("%s: R for cores keeps the issue cycles", label), span_none, span_core);
      check_eq($sformatf("%s: last result with R for L2s", label), BURST_RET_CYCLES, span_l2);
      check_eq($sformatf("%s: last result with R for both", label), BURST_RET_CYCLES, span_all);
      $display("MEASURE breakeven burst %s: last result %0d cycles after first request without R, %0d with R",
               label, span_none, span_all);
    end
  endtask

  // Every placement of the four cluster requests in a burst, the cores in
  // ascending order around them: 63 cycles with R, and 58 or 59 without R
  // for every seventh placement
  task automatic test_ret_placements();
    int count;
    int hist_none[3];
    test_name  = "ret_placements";
    mirror_off = 1'b1;
    count      = 0;
    hist_none  = '{0, 0, 0};
    for (int a = 0; a < N_CTX; a++) begin
      for (int b = a + 1; b < N_CTX; b++) begin
        for (int c = b + 1; c < N_CTX; c++) begin
          for (int e = c + 1; e < N_CTX; e++) begin
            int core;
            int cluster;
            int span_none;
            int span_all;
            string label;
            core    = 0;
            cluster = N_CORE;
            for (int i = 0; i < N_CTX; i++) begin
              if (i == a || i == b || i == c || i == e) begin
                order[i] = cluster;
                cluster  = cluster + 1;
              end else begin
                order[i] = core;
                core     = core + 1;
              end
            end
            label = "placement";
            span_none = 58;
            if (count % 7 == 0) burst_ret({label, ", no R"}, 1'b0, 1'b0, 46, 1'b0, span_none);
            burst_ret({label, ", R for both"}, 1'b1, 1'b1, 48, 1'b0, span_all);
            if (span_all == BURST_RET_CYCLES) pass_check();
            else fail_check($sformatf("%s: last result with R after %0d cycles", label, span_all));
            if (span_none == 58 || span_none == 59) pass_check();
            else fail_check($sformatf("%s: last result without R after %0d cycles", label, span_none));
            if (count % 7 == 0 && span_none >= 58 && span_none <= 60) hist_none[span_none-58]++;
            if (span_all != BURST_RET_CYCLES || span_none < 58 || span_none > 59)
              $display("placement of the clusters at %0d %0d %0d %0d: %0d and %0d cycles", a, b, c,
                       e, span_none, span_all);
            count = count + 1;
          end
        end
      end
    end
    check_eq("placements run", 4845, count);
    $display({"MEASURE breakeven placements: %0d run with R, all at %0d cycles; %0d run without R, ",
              "%0d at 58 and %0d at 59 cycles"}, count, BURST_RET_CYCLES, hist_none[0] + hist_none[1],
             hist_none[0], hist_none[1]);
  endtask

  // The R enable of a pending context follows its latest request, except one
  // that merges into the chain starting in its cycle
  task automatic test_ret_merge();
    be_coef_t core_set;
    be_coef_t l2_set;
    test_name  = "ret_merge";
    mirror_off = 1'b1;
    core_set   = with_ret(mdl_example_core_set(), 16'd4, 16'd64, 16'd0);
    l2_set     = with_ret(mdl_example_l2_set(), 16'd16, 16'd256, 16'd256);
    commit_sets(core_set, l2_set);
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    for (int k = 0; k < 4; k++) begin
      logic first_ret;
      logic last_ret;
      first_ret = logic'(k[0]);
      last_ret  = !first_ret;

      // The context's own chain in flight holds its next request pending
      clear_observations();
      request_ret((k < 2) ? 17 : 5, last_ret);
      tick();
      tick();
      request_ret((k < 2) ? 17 : 5, first_ret);
      tick();
      request_ret((k < 2) ? 17 : 5, last_ret);
      tick();
      ticks(70);
      check_eq($sformatf("merge %0d: results of the held context", k), 2, res_seen[(k<2)?17:5]);
      check_result($sformatf("merge %0d, latest R %0b", k, last_ret), (k < 2) ? 17 : 5,
                   (k < 2) ? l2_set : core_set, mdl_ctx_dirty((k < 2) ? 17 : 5, dirty), last_ret);
    end

    // A request in the start cycle merges into the started chain
    for (int k = 0; k < 2; k++) begin
      clear_observations();
      request_ret(18, logic'(k));
      tick();
      request_ret(18, !logic'(k));
      tick();
      ticks(CLUSTER_RET_LATENCY + 4);
      check_eq($sformatf("start merge %0d: results", k), 1, res_seen[18]);
      check_result($sformatf("start merge %0d", k), 18, l2_set, dirty[2], logic'(k));
      check_eq($sformatf("start merge %0d: latency", k), chain_latency(18, logic'(k)),
               res_cycle[18] - req_cycle[18] + 1);
    end
  endtask

  // ===========================================================================
  // Commits with chains in flight
  // ===========================================================================
  // Sets that differ in every field that a result reads
  function automatic be_coef_t commit_set(input int kind, input int n);
    be_coef_t c;
    c = (kind == 0) ? mdl_example_core_set() : mdl_example_l2_set();
    c.e_fixed   = c.e_fixed + E_FIXED_W'(n * 24'h000731);
    c.e_line    = c.e_line + E_LINE_W'(n * 16'h0053);
    c.recip     = c.recip + RECIP_W'(n * 16'h0047);
    c.c_line    = c.c_line + C_LINE_W'(n * 8'h07);
    c.k_tick    = c.k_tick + K_TICK_W'(n * 16'h0391);
    c.t_restore = c.t_restore + DUR_W'(n * 11);
    return with_ret(c, DUR_W'(16 + 7 * n), DUR_W'(256 + 41 * n), DUR_W'(256 + 300 * n));
  endfunction

  // Chains that started before the load finish on the old sets and later
  // chains use the new ones. The commit comes at several points of a
  // stream of requests with R for the even cores and clusters 16 and 18.
  task automatic test_commit_in_flight();
    int order_of[N_CTX];
    test_name  = "commit_in_flight";
    mirror_off = 1'b1;
    dirty      = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    factor     = {8'h18, 8'h28};
    order_of   = '{16, 3, 17, 5, 19, 9, 18, 2, 0, 4, 6, 8, 10, 12, 14, 1, 7, 11, 13, 15};
    for (int x = 0; x < N_CTX; x++) begin
      check(mdl_be_tbe(commit_set(mdl_ctx_kind(x), 0), mdl_ctx_dirty(x, dirty))
            != mdl_be_tbe(commit_set(mdl_ctx_kind(x), 1), mdl_ctx_dirty(x, dirty)), $sformatf(
            "ctx %0d: T_be of the two sets distinguishable", x));
    end
    for (int at = 0; at < 24; at++) begin
      string label;
      label = $sformatf("commit with the request %0d", at);
      commit_sets(commit_set(0, 0), commit_set(1, 0));
      clear_observations();
      bank_start(1'b0, 1'b0);
      for (int x = 0; x < N_CTX; x++) chain_ret[x] = (x % 2 == 0);
      bank_add(commit_set(0, 0), commit_set(1, 0));
      bank_add(commit_set(0, 1), commit_set(1, 1));
      for (int i = 0; i < N_CTX + 4; i++) begin
        if (i == at) begin
          shadow[0] = commit_set(0, 1);
          shadow[1] = commit_set(1, 1);
          commit    = 1'b1;
        end
        if (i < N_CTX) request_ret(order_of[i], chain_ret[order_of[i]]);
        tick();
      end
      ticks(80);
      bank_check = 1'b0;
      for (int x = 0; x < N_CTX; x++) check_eq($sformatf("%s ctx %0d: results", label, x), 1,
                                               res_seen[x]);
      check_loads(label, 1, COMMIT_RET_BOUND);
      check_eq($sformatf("%s: load in the first cycle of the commit", label),
               commit_first_cycle + 1, commit_pulse_cycle);
      if (at > 0 && at < N_CTX) begin
        check(bank_old_late > 0, $sformatf("%s: results on the old sets after the load", label));
        check(bank_on_set[1] > 0, $sformatf("%s: results on the new sets", label));
      end
      cov_start_in_load = cov_start_in_load + bank_start_in_load;
    end
    factor = {N_BE_KIND{8'h20}};
  endtask

  // A commit set again in the cycle after the pulse of the one before. The
  // second loads once the chains of the old bank are done, at most
  // COMMIT_BOUND cycles after the first load, or COMMIT_RET_BOUND with R
  // cluster chains. A cluster chain that starts in the first load cycle
  // makes that bound exact.
  task automatic test_commit_back_to_back();
    test_name  = "commit_back_to_back";
    mirror_off = 1'b1;
    dirty      = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    for (int r = 0; r < 4; r++) begin
      logic  l2_ret;
      int    bound;
      int    x;
      int    held;
      logic  again;
      string label;
      l2_ret = logic'(r % 2);
      bound  = l2_ret ? COMMIT_RET_BOUND : COMMIT_BOUND;
      label  = $sformatf("round %0d, R %0b", r, l2_ret);
      held   = N_CORE + r;
      commit_sets(commit_set(0, 0), commit_set(1, 0));
      clear_observations();
      bank_start(logic'(r / 2), l2_ret);
      bank_add(commit_set(0, 0), commit_set(1, 0));
      bank_add(commit_set(0, 1), commit_set(1, 1));
      bank_add(commit_set(0, 2), commit_set(1, 2));
      request_ret(held, l2_ret);
      tick();
      shadow[0] = commit_set(0, 1);
      shadow[1] = commit_set(1, 1);
      commit    = 1'b1;
      again     = 1'b0;
      x         = 0;
      for (int i = 0; i < 60; i++) begin
        if (!again && commit_pulse_cycle >= 0) begin
          shadow[0] = commit_set(0, 2);
          shadow[1] = commit_set(1, 2);
          commit    = 1'b1;
          again     = 1'b1;
        end
        if (i % 2 == 0) begin
          x = (x + 5) % N_CTX;
          if (x == held) x = (x + 1) % N_CTX;
          request_ret(x, chain_ret[x]);
        end
        tick();
      end
      ticks(80);
      bank_check = 1'b0;
      check_loads(label, 2, bound);
      if (load_q.size() == 2) begin
        check_eq($sformatf("%s: cluster %0d started in the first load cycle", label, held),
                 load_q[0], res_cycle[held] - chain_span(held, l2_ret));
        check_eq($sformatf("%s: second load after the first", label), bound, load_q[1] - load_q[0]);
      end
      for (int n = 0; n < 3; n++)
        check(bank_on_set[n] > 0, $sformatf("%s: results on set %0d", label, n));
      $display("MEASURE breakeven back-to-back commits %s: second load %0d cycles after the first",
               label, (load_q.size() == 2) ? load_q[1] - load_q[0] : -1);
    end
  endtask

  // The 20-context burst with both clients requesting in every cycle, run
  // once without a commit and once with a commit at each cycle offset from
  // the first request to the last result. Each run starts from reset, so
  // runs differ only in the commit. A chain never waits between passes, so
  // equal result cycles mean equal start cycles.
  task automatic burst_commit_run(input logic l2_ret, input int lead, input int commit_at,
                                  input int tail, output int first);
    dp_req       = '0;
    clients_full = '0;
    commit       = 1'b0;
    for (int k = 0; k < N_DP_CLIENT; k++) gnt_seen[k] = 1'b0;
    shadow[0] = commit_set(0, 0);
    shadow[1] = commit_set(1, 0);
    do_reset();
    bank_start(1'b1, l2_ret);
    bank_add(commit_set(0, 0), commit_set(1, 0));
    bank_add(commit_set(0, 1), commit_set(1, 1));
    ticks(2);
    clients_full = 2'b11;
    ticks(lead);
    first = -1;
    for (int i = 0; i < N_CTX + tail; i++) begin
      if (i == commit_at) begin
        shadow[0] = commit_set(0, 1);
        shadow[1] = commit_set(1, 1);
        commit    = 1'b1;
      end
      if (i < N_CTX) request_ret(order[i], chain_ret[order[i]]);
      tick();
      if (i == 0) first = req_cycle[order[0]];
    end
    clients_full = '0;
    bank_check   = 1'b0;
    ticks(12);
  endtask

  // Client grants of the run without a commit
  int gnt_ref[$];
  int gnt_k_ref[$];

  task automatic test_commit_burst_clients();
    int worst[2];
    test_name  = "commit_burst_clients";
    mirror_off = 1'b1;
    dirty      = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    worst      = '{0, 0};
    for (int r = 0; r < 8; r++) begin
      logic l2_ret;
      int   lead;
      int   first;
      int   span_ref;
      int   bound;
      int   res_ref   [N_CTX];
      l2_ret = logic'(r % 2);
      lead   = (r / 4 == 0) ? 1 : 6;
      bound  = l2_ret ? BURST_BOTH_R : BURST_BOTH;
      for (int i = 0; i < N_CTX; i++) order[i] = i;
      if (r % 4 >= 2) order = '{7, 1, 13, 16, 10, 9, 12, 6, 14, 4, 11, 15, 3, 5, 18, 2, 19, 17, 8, 0};

      // Reference run without a commit
      burst_commit_run(l2_ret, lead, -1, 90, first);
      span_ref = last_res_cycle - first;
      check_eq($sformatf("round %0d without a commit: results", r), N_CTX, res_count);
      check(span_ref <= bound, $sformatf("round %0d without a commit: last result after %0d cycles, bound %0d", r,
                                         span_ref, bound));
      for (int x = 0; x < N_CTX; x++) res_ref[x] = res_cycle[x] - first;
      gnt_ref.delete();
      gnt_k_ref.delete();
      foreach (gnt_cycle_q[i]) begin
        gnt_ref.push_back(gnt_cycle_q[i] - first);
        gnt_k_ref.push_back(gnt_client_q[i]);
      end

      for (int at = 0; at <= span_ref + 1; at++) begin
        string label;
        int    span;
        int    moved;
        label = $sformatf("round %0d, R %0b, commit at offset %0d", r, l2_ret, at);
        burst_commit_run(l2_ret, lead, at, 90, first);
        span  = last_res_cycle - first;
        moved = 0;
        check_eq($sformatf("%s: results", label), N_CTX, res_count);
        for (int x = 0; x < N_CTX; x++) if (res_cycle[x] - first != res_ref[x]) moved = moved + 1;
        check_eq($sformatf("%s: chains whose result cycle moved", label), 0, moved);
        check_eq($sformatf("%s: client grants", label), gnt_ref.size(), gnt_cycle_q.size());
        moved = 0;
        foreach (gnt_cycle_q[i]) begin
          if (i >= gnt_ref.size()) break;
          if (gnt_cycle_q[i] - first != gnt_ref[i] || gnt_client_q[i] != gnt_k_ref[i])
            moved = moved + 1;
        end
        check_eq($sformatf("%s: client grants moved", label), 0, moved);
        check(span <= bound, $sformatf("%s: last result after %0d cycles, bound %0d", label, span,
                                       bound));
        check_loads(label, 1, COMMIT_RET_BOUND);
        check_eq($sformatf("%s: load cycle", label), first + at, commit_pulse_cycle - 1);
        if (span > worst[l2_ret]) worst[l2_ret] = span;
      end
    end
    $display({"MEASURE breakeven burst with both clients and a commit at every offset: ",
              "last result at most %0d cycles without R, %0d with R"}, worst[0], worst[1]);
  endtask

  // Random requests with the R enable fixed per context in each phase
  task automatic test_ret_random(input int phases, input int cycles);
    logic     ret_of[N_CTX];
    be_coef_t core_set;
    be_coef_t l2_set;
    test_name  = "ret_random";
    mirror_off = 1'b1;
    for (int p = 0; p < phases; p++) begin
      core_set = random_ret_set();
      l2_set   = random_ret_set();
      commit_sets(core_set, l2_set);
      for (int k = 0; k < N_CLUSTER; k++) dirty[k] = random_dirty();
      for (int k = 0; k < N_BE_KIND; k++)
        factor[k] = (rand_below(4) == 0) ? 8'h00 : FACTOR_W'(rand32());
      for (int x = 0; x < N_CTX; x++) ret_of[x] = logic'(rand_below(3) != 0);
      clear_observations();
      clients_on = 1'b1;
      for (int i = 0; i < cycles + 60; i++) begin
        int seen;
        if (i == cycles) clients_on = 1'b0;
        if (i < cycles && rand_below(3) == 0) begin
          int x;
          x = rand_below(N_CTX);
          request_ret(x, ret_of[x]);
        end
        seen = res_count;
        tick();
        if (res_count != seen) begin
          int x;
          x = last_res_ctx;
          check_result($sformatf("random phase %0d", p), x, (x >= N_CORE) ? l2_set : core_set,
                       mdl_ctx_dirty(x, dirty), ret_of[x]);
        end
      end
      check(res_count > cycles / 6, $sformatf("random phase %0d: %0d results", p, res_count));
    end
    factor = {N_BE_KIND{8'h20}};
  endtask

  // ===========================================================================
  // Client share under break-even load
  // ===========================================================================
  // Every context is requested in turn, one request per cycle, which keeps
  // the datapath full of chains, while the clients of mask request in every
  // cycle. Each client must be granted within CLIENT_BOUND cycles and get at
  // least one slot in every CLIENT_BOUND + 1 cycles, and the chains, of at
  // most six passes, must go on delivering results.
  task automatic storm(input string label, input int cycles, input logic ret,
                       input logic [N_DP_CLIENT-1:0] mask);
    int       x;
    int       seen;
    logic     ret_of [N_CTX];
    be_coef_t core_set;
    be_coef_t l2_set;
    core_set = with_ret(mdl_example_core_set(), 16'd4, 16'd64, 16'd0);
    l2_set   = with_ret(mdl_example_l2_set(), 16'd16, 16'd256, 16'd256);
    commit_sets(core_set, l2_set);
    for (int i = 0; i < N_CTX; i++) ret_of[i] = ret && (i >= N_CORE || rand_below(2) == 0);
    clear_observations();
    clients_full = mask;
    x = rand_below(N_CTX);
    for (int i = 0; i < cycles; i++) begin
      x = (rand_below(8) == 0) ? rand_below(N_CTX) : (x + 1) % N_CTX;
      request_ret(x, ret_of[x]);
      seen = res_count;
      tick();
      if (res_count != seen && ret) begin
        check_result(label, last_res_ctx, (last_res_ctx >= N_CORE) ? l2_set : core_set,
                     mdl_ctx_dirty(last_res_ctx, dirty), ret_of[last_res_ctx]);
      end
    end
    clients_full = '0;
    for (int k = 0; k < N_DP_CLIENT; k++) begin
      if (!mask[k]) continue;
      check(client_worst[k] <= CLIENT_BOUND, $sformatf(
            "%s: client %0d waited %0d cycles, bound %0d", label, k, client_worst[k], CLIENT_BOUND
            ));
      check(client_grants[k] >= cycles / (CLIENT_BOUND + 1), $sformatf(
            "%s: client %0d granted %0d times in %0d cycles", label, k, client_grants[k], cycles));
      $display("MEASURE breakeven storm %s: client %0d worst wait %0d cycles, %0d grants in %0d cycles",
               label, k, client_worst[k], client_grants[k], cycles);
    end
    check(res_count > cycles / 8, $sformatf("%s: %0d break-even results in %0d cycles", label,
                                            res_count, cycles));
    ticks(200);
  endtask

  task automatic test_client_storm();
    test_name = "client_storm";
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    ticks(100);
    do_reset();
    mirror_off = 1'b0;
    storm("est alone", 3000, 1'b0, 2'b01);
    storm("cap alone", 3000, 1'b0, 2'b10);
    storm("both", 3000, 1'b0, 2'b11);
    mirror_off = 1'b1;
    storm("both, R", 4000, 1'b1, 2'b11);
    storm("est alone, R", 3000, 1'b1, 2'b01);

    // The mirror does not know R, so it takes up again after a reset
    do_reset();
    mirror_off = 1'b0;
    commit_sets(mdl_example_core_set(), mdl_example_l2_set());
  endtask

  // The 20-context burst with clients requesting in every cycle from a
  // varied cycle before the burst, so that their forced slots fall at every
  // phase of it
  task automatic test_burst_clients();
    int worst[4];
    int span;
    test_name  = "burst_clients";
    mirror_off = 1'b1;
    burst_core_set = with_ret(mdl_example_core_set(), 16'd4, 16'd64, 16'd0);
    burst_l2_set   = with_ret(mdl_example_l2_set(), 16'd16, 16'd256, 16'd256);
    commit_sets(burst_core_set, burst_l2_set);
    dirty = {17'd131071, 17'd65536, 17'd30000, 17'd1000};
    worst = '{0, 0, 0, 0};
    for (int r = 0; r < 160; r++) begin
      int lead;
      int mode;
      logic l2_ret;
      mode = r % 4;
      l2_ret = mode >= 2;
      lead = rand_below(CLIENT_WAIT + 2);
      for (int i = 0; i < N_CTX; i++) order[i] = i;
      if (r % 8 >= 4) order = '{7, 1, 13, 16, 10, 9, 12, 6, 14, 4, 11, 15, 3, 5, 18, 2, 19, 17, 8, 0};
      else begin
        for (int i = N_CTX - 1; i > 0; i--) begin
          int j;
          int t;
          j = rand_below(i + 1);
          t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
      end
      clients_full = (mode % 2 == 0) ? 2'b01 : 2'b11;
      ticks(lead);
      burst_ret($sformatf("burst %0d with clients %b", r, clients_full), 1'b1, l2_ret, 95, 1'b1,
                span);
      clients_full = '0;
      ticks(20);
      if (span > worst[mode]) worst[mode] = span;
    end
    $display("MEASURE breakeven burst with the estimation client: last result at most %0d cycles without R, %0d with R",
             worst[0], worst[2]);
    $display("MEASURE breakeven burst with both clients: last result at most %0d cycles without R, %0d with R",
             worst[1], worst[3]);
    check(worst[0] <= BURST_EST && worst[2] <= BURST_EST_R, $sformatf(
          "bursts with the estimation client: %0d and %0d cycles, bounds %0d and %0d", worst[0],
          worst[2], BURST_EST, BURST_EST_R));
    check(worst[1] <= BURST_BOTH && worst[3] <= BURST_BOTH_R, $sformatf(
          "bursts with both clients: %0d and %0d cycles, bounds %0d and %0d", worst[1], worst[3],
          BURST_BOTH, BURST_BOTH_R));
    ticks(20);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    cyc = 0;
    n_pass = 0;
    n_fail = 0;
    n_reports = 0;
    rng_state = 32'h1F2E_3D4C;
    mirror_on = 1'b0;
    clients_on = 1'b0;
    rst_n = 1'b0;
    shadow = '0;
    commit = 1'b0;
    factor = {N_BE_KIND{8'h20}};
    dirty = '0;
    req = 1'b0;
    req_ctx = '0;
    req_ret = 1'b0;
    mirror_off = 1'b0;
    dp_req = '0;
    dp_op = '0;
    for (int k = 0; k < N_DP_CLIENT; k++) gnt_seen[k] = 1'b0;
    cov_merge = 0;
    cov_rerequest = 0;
    cov_commit_in_flight = 0;
    cov_commit_held = 0;
    cov_start_in_load = 0;
    bank_check = 1'b0;
    waiting_q = 1'b0;
    core_tx_q = '0;
    cov_client_under_load = 0;
    cov_factor_zero = 0;
    cov_tbe_sat = 0;
    cov_fb_sat = 0;
    cov_client_urgent = 0;
    clients_full = '0;
    for (int k = 0; k < N_DP_CLIENT; k++) client_held[k] = 0;
    clear_observations();
    $display("ASSUME in-flight bits clear after the result cycle: a context re-requested while in");
    $display("ASSUME flight can start, and a commit waiting for the bank of a chain can load, at");
    $display("ASSUME the earliest in the cycle after that chain's result cycle.");

    test_reset_sets();
    test_corners();
    test_saturation();
    test_factor();
    test_kind();
    test_burst();
    test_commit_burst();
    test_clients();
    test_random(6000);
    test_reset_traffic();
    test_random(3000);
    test_ret_values();
    test_ret_commit();
    test_ret_burst();
    test_ret_placements();
    test_ret_merge();
    test_commit_in_flight();
    test_commit_back_to_back();
    test_commit_burst_clients();
    test_ret_random(12, 800);
    test_client_storm();
    test_burst_clients();

    // The mirror takes up again after a reset
    mirror_off = 1'b0;
    test_name  = "after_ret";
    shadow[0]  = mdl_example_core_set();
    shadow[1]  = mdl_example_l2_set();
    do_reset();
    test_random(2000);

    $display("COVER merged requests %0d, requests while in flight %0d", cov_merge, cov_rerequest);
    $display("COVER commit cycles with chains in flight %0d, held behind the other bank %0d",
             cov_commit_in_flight, cov_commit_held);
    $display("COVER chains started in a load cycle %0d", cov_start_in_load);
    check(cov_commit_held > 0, "commits held behind the other bank seen");
    check(cov_start_in_load > 0, "chains started in a load cycle seen");
    $display("COVER client grants while chains in flight %0d, factor 0 results %0d",
             cov_client_under_load, cov_factor_zero);
    $display("COVER saturated T_be %0d, saturated fallback only %0d", cov_tbe_sat, cov_fb_sat);
    $display("COVER client grants after a wait of %0d cycles or more %0d", CLIENT_WAIT,
             cov_client_urgent);
    check(cov_client_urgent > 0, "client grants after the share wait seen");
    $display("RESULT breakeven: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
