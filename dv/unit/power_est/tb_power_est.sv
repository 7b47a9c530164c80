// =============================================================================
// tb_power_est.sv : power estimation unit testbench
// =============================================================================

`timescale 1ns / 100ps

// With LIVE_SETTINGS set, weights and the leakage table are also written
// while a window is processed (tb_power_est_live). BIG_WINDOW runs only the
// saturated long window of tb_power_est_big.
module tb_power_est #(
    parameter logic LIVE_SETTINGS = 1'b0,
    parameter logic BIG_WINDOW    = 1'b0
);
  import pnc_pkg::*;
  import pnc_model_est_pkg::*;

`ifdef __ICARUS__
  // Icarus runs a shorter selection to stay near a minute
  localparam logic SHORT = 1'b1;
`else
  localparam logic SHORT = 1'b0;
`endif
  localparam logic BIG_RUN = BIG_WINDOW && !SHORT;
  localparam int WATCHDOG_CYCLES = BIG_RUN ? 6000000 : 3000000;
  localparam int MAX_REPORTS = 40;
  localparam int SEED_DEFAULT = 20261;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================
  logic                                                    clk;
  logic                                                    rst_n;
  logic                                                    tick;
  logic       [            3:0]                            window_log2;
  logic       [     N_KIND-1:0][N_CLASS-1:0][WEIGHT_W-1:0] act_weight;
  logic                                                    energy_clear;
  logic       [      DOM_W-1:0]                            energy_sel;
  logic                                                    energy_sel_wr;
  logic       [      N_DOM-1:0][N_CLASS-1:0]               activity;
  seq_state_e [      N_DOM-1:0]                            dom_state;
  logic       [     N_RAIL-1:0][  VID_W-1:0]               rail_vid;
  logic       [     N_RAIL-1:0][ TEMP_W-1:0]               rail_temp;
  logic       [     N_RAIL-1:0]                            rail_temp_valid;
  logic       [      N_DOM-1:0]                            dom_ret;
  logic       [      N_DOM-1:0]                            dom_down;
  logic       [  N_BE_KIND-1:0][   LEAK_W-1:0]             ret_leak;
  logic                                                    leak_rd_en;
  logic       [            7:0]                            leak_rd_addr;
  logic       [     LEAK_W-1:0]                            leak_rd_data;
  logic                                                    pkg_power_valid;
  logic       [    POWER_W-1:0]                            pkg_power;
  logic       [   ENERGY_W-1:0]                            pkg_energy;
  logic       [   ENERGY_W-1:0]                            energy_snap;
  logic                                                    energy_snap_valid;

  // Shared datapath
  be_coef_t   [  N_BE_KIND-1:0]                            be_shadow;
  logic                                                    be_req;
  logic       [      CTX_W-1:0]                            be_req_ctx;
  logic       [N_DP_CLIENT-1:0]                            dp_req;
  dp_op_t     [N_DP_CLIENT-1:0]                            dp_op;
  logic                                                    est_req;
  dp_op_t                                                  est_op;
  logic                                                    other_req;
  dp_op_t                                                  other_op;
  logic       [N_DP_CLIENT-1:0]                            dp_gnt;
  logic       [N_DP_CLIENT-1:0]                            dp_res_valid;
  logic       [     DP_R_W-1:0]                            dp_res;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pnc_power_est u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_tick             (tick),
      .i_window_log2      (window_log2),
      .i_act_weight       (act_weight),
      .i_energy_clear     (energy_clear),
      .i_energy_sel       (energy_sel),
      .i_energy_sel_wr    (energy_sel_wr),
      .i_dom_activity     (activity),
      .i_dom_state        (dom_state),
      .i_rail_vid         (rail_vid),
      .i_rail_temp        (rail_temp),
      .i_rail_temp_valid  (rail_temp_valid),
      .i_dom_ret          (dom_ret),
      .i_dom_down         (dom_down),
      .i_ret_leak         (ret_leak),
      .o_leak_rd_en       (leak_rd_en),
      .o_leak_rd_addr     (leak_rd_addr),
      .i_leak_rd_data     (leak_rd_data),
      .o_dp_req           (est_req),
      .o_dp_op            (est_op),
      .i_dp_gnt           (dp_gnt[DP_EST]),
      .i_dp_res_valid     (dp_res_valid[DP_EST]),
      .i_dp_res           (dp_res),
      .o_pkg_power        (pkg_power),
      .o_pkg_power_valid  (pkg_power_valid),
      .o_pkg_energy       (pkg_energy),
      .o_energy_snap      (energy_snap),
      .o_energy_snap_valid(energy_snap_valid)
  );

  // The break-even client keeps the datapath busy on demand
  assign dp_req[DP_EST] = est_req;
  assign dp_op[DP_EST]  = est_op;
  assign dp_req[DP_CAP] = other_req;
  assign dp_op[DP_CAP]  = other_op;

  pnc_breakeven u_breakeven (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_be_shadow      (be_shadow),
      .i_be_commit      (1'b0),
      .o_be_committed   (),
      .i_fallback_factor({N_BE_KIND{8'h20}}),
      .i_l2_dirty       ({N_CLUSTER{17'd5000}}),
      .i_req            (be_req),
      .i_req_ctx        (be_req_ctx),
      .o_res_valid      (),
      .o_res_ctx        (),
      .o_res_tbe        (),
      .o_res_fallback   (),
      .i_dp_req         (dp_req),
      .i_dp_op          (dp_op),
      .o_dp_gnt         (dp_gnt),
      .o_dp_res_valid   (dp_res_valid),
      .o_dp_res         (dp_res)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int    cyc;
  int    n_pass;
  int    n_fail;
  int    n_reports;
  string test_name;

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

  function automatic int chance(input int per_mille);
    return int'($urandom_range(999, 0) < per_mille);
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      n_fail = n_fail + 1;
      $display("FAIL watchdog expired in test %s", test_name);
      $display("RESULT power_est: %0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end
  end

  // ===========================================================================
  // Leakage RAM behind the read port
  // ===========================================================================
  // Data is driven only in the cycle after a read; other cycles carry noise so
  // that a read of stale data shows.
  logic [LEAK_W-1:0] leak_mem[LEAK_DEPTH];

  always @(posedge clk) begin
    if (leak_rd_en) leak_rd_data <= leak_mem[leak_rd_addr];
    else leak_rd_data <= LEAK_W'($urandom);
  end

  // ===========================================================================
  // Time base
  // ===========================================================================
  int tick_period;
  int tick_phase;

  always @(posedge clk) begin
    if (tick_phase + 1 >= tick_period) tick_phase <= 0;
    else tick_phase <= tick_phase + 1;
  end

  assign tick = rst_n && (tick_phase == tick_period - 1);

  // ===========================================================================
  // Break-even load and the second client
  // ===========================================================================
  int be_load;
  int other_client;
  int be_ctx_next;

  always @(negedge clk) begin
    be_req = 1'b0;
    if (be_load >= 1000 || chance(be_load) != 0) begin
      be_req = 1'b1;
      be_req_ctx = CTX_W'(be_ctx_next);
      be_ctx_next = (be_ctx_next + 1) % N_CTX;
    end
    if (dp_gnt[DP_CAP] || !other_req) begin
      other_req = chance(other_client) != 0;
      other_op  = {DP_A_W'($urandom), DP_B_W'($urandom), DP_SHIFT_W'($urandom), $urandom};
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The model sees the inputs and outputs of every cycle at its rising edge.
  // Drained totals are kept as prefix sums over sweeps, so the counts of a
  // window are the difference of two prefixes.
  localparam int PREFIX_RING = BIG_RUN ? 65536 : 2048;
  localparam int ACC_RING = 4;
  localparam int WIN_RING = 16;
  localparam int SNAP_MAX = 16;
  localparam longint unsigned NOT_SEEN = 64'hFFFF_FFFF_FFFF_FFFF;

  int mc;
  int m_sweeps_done;
  longint unsigned m_prefix[PREFIX_RING*N_DOM*N_SLOT];
  longint unsigned m_acc[ACC_RING*N_DOM*N_SLOT];
  logic [VID_W-1:0] m_sweep_vid[PREFIX_RING*N_RAIL];
  logic [TEMP_W-1:0] m_sweep_temp[PREFIX_RING*N_RAIL];
  logic m_sweep_tvalid[PREFIX_RING*N_RAIL];

  // Windows: n counts ticks, the drain side closes and flips
  int m_tick_win;
  int m_tick_count;
  int m_code[WIN_RING];
  int m_boundary[WIN_RING];
  int m_start_sweep[WIN_RING];
  int m_flip_sweep[WIN_RING];
  int m_drain_win;
  int m_report_win;
  int m_last_valid_cycle;
  int m_last_boundary;

  // Settings before a write during processing
  logic live_pending;
  int live_window;
  int live_splits;
  logic [N_KIND-1:0][N_CLASS-1:0][WEIGHT_W-1:0] live_old_weight;
  logic [LEAK_W-1:0] live_old_leak[LEAK_DEPTH];
  longint unsigned m_term_old[N_DOM*N_SLOT];
  longint unsigned m_term_new[N_DOM*N_SLOT];

  // Retained ticks of the cores and L2s, drained with the second row pair
  longint unsigned m_ret_prefix[PREFIX_RING*N_RET];
  longint unsigned m_ret_acc[ACC_RING*N_RET];
  longint unsigned m_ret_term[N_DOM];
  int m_ret_ops;
  int m_ret_windows;
  int est_grants;
  int proc_start;
  int proc_worst;
  int flip_last;
  int flip_gap_worst;
  longint unsigned m_tick_worst;
  int est_held;
  int est_wait_worst;

  // Running energy
  longint unsigned m_dom_run[N_DOM];
  longint unsigned m_pkg_run;
  longint unsigned m_energy[N_DOM];
  logic m_clear_pending;
  logic m_clear_exact;
  int m_windows_checked;
  int m_deferred;
  int m_merged;

  // Snapshots under check
  int snap_req_cycle;
  int snap_dom;
  logic snap_open;
  longint unsigned snap_before;
  int snap_window;
  int snaps_checked;

  function automatic int pidx(input int sweep, input int dom, input int slot);
    return ((sweep % PREFIX_RING) * N_DOM + dom) * N_SLOT + slot;
  endfunction

  function automatic int aidx(input int sweep, input int dom, input int slot);
    return ((sweep % ACC_RING) * N_DOM + dom) * N_SLOT + slot;
  endfunction

  function automatic int ridx(input int sweep, input int dom);
    return (sweep % PREFIX_RING) * N_RET + dom;
  endfunction

  function automatic int racc(input int sweep, input int dom);
    return (sweep % ACC_RING) * N_RET + dom;
  endfunction

  task automatic model_reset();
    mc = 0;
    m_sweeps_done = 0;
    for (int i = 0; i < ACC_RING * N_DOM * N_SLOT; i++) m_acc[i] = 0;
    for (int i = 0; i < ACC_RING * N_RET; i++) m_ret_acc[i] = 0;
    for (int d = 0; d < N_RET; d++) m_ret_prefix[ridx(0, d)] = 0;
    for (int d = 0; d < N_DOM; d++) begin
      for (int s = 0; s < N_SLOT; s++) m_prefix[pidx(0, d, s)] = 0;
      m_dom_run[d] = 0;
    end
    m_tick_win = 0;
    m_tick_count = 0;
    m_code[0] = mdl_window_code(window_log2);
    m_start_sweep[0] = 0;
    m_boundary[0] = -1;
    m_drain_win = 0;
    m_report_win = 0;
    m_last_valid_cycle = -1;
    m_last_boundary = -1000;
    m_pkg_run = 0;
    m_clear_pending = 1'b0;
    snap_open = 1'b0;
  endtask

  // Events of cycle mc into the sweep that drains them
  task automatic model_count();
    logic [N_DOM*N_CLASS-1:0] act_seen;
    act_seen = activity;
    for (int d = 0; d < N_DOM; d++) begin
      for (int c = 0; c < N_CLASS; c++) begin
        if (act_seen[d*N_CLASS+c]) begin
          m_acc[aidx(mdl_drain_sweep(mc, mdl_row_pair(d, c)), d, c)] += 1;
        end
      end
      if (tick && mdl_leaking(dom_state[d])) begin
        m_acc[aidx(mdl_drain_sweep(mc, mdl_row_pair(d, SLOT_LEAK)), d, SLOT_LEAK)] += 1;
      end
      if (d < N_RET && tick && dom_ret[d] && dom_down[d]) begin
        m_ret_acc[racc(mdl_drain_sweep(mc, mdl_ret_row_pair(d)), d)] += 1;
      end
    end
  endtask

  // A boundary is pending from its cycle until its window starts closing,
  // which is at once for the window after a flip when the boundary came before
  // the flip
  function automatic logic boundary_pending();
    int d;
    int close;
    d = m_drain_win;
    if (m_tick_win >= d + 2) return 1'b1;
    if (m_tick_win != d + 1) return 1'b0;
    close = mdl_sweep_after(m_boundary[d%WIN_RING]);
    if (close < m_start_sweep[d%WIN_RING]) close = m_start_sweep[d%WIN_RING];
    return (mc / SWEEP_CYCLES) < close;
  endfunction

  // Ticks and boundaries; the code of the next window is taken at the
  // boundary. A boundary that finds one pending is merged into that window,
  // and the ticks restart for a window of the new code.
  task automatic model_ticks();
    if (!tick) return;
    m_tick_count = m_tick_count + 1;
    if (m_tick_count == mdl_window_ticks(m_code[m_tick_win%WIN_RING]) && boundary_pending()) begin
      m_merged = m_merged + 1;
      m_last_boundary = mc;
      m_tick_count = 0;
      m_code[m_tick_win%WIN_RING] = mdl_window_code(window_log2);
    end else if (m_tick_count == mdl_window_ticks(m_code[m_tick_win%WIN_RING])) begin
      m_boundary[m_tick_win%WIN_RING] = mc;
      m_last_boundary = mc;
      m_tick_win = m_tick_win + 1;
      m_code[m_tick_win%WIN_RING] = mdl_window_code(window_log2);
      m_boundary[m_tick_win%WIN_RING] = -1;
      m_tick_count = 0;
      if (m_tick_win - m_report_win >= WIN_RING - 2) fail_check("windows pile up unreported");
    end
  endtask

  // A sweep starts: the flip of the closing window happens when its closing
  // sweep is over and the last window's power has been given.
  task automatic model_sweep_start();
    int sweep;
    int b;
    int close;
    sweep = mc / SWEEP_CYCLES;
    for (int r = 0; r < N_RAIL; r++) begin
      m_sweep_vid[(sweep%PREFIX_RING)*N_RAIL+r] = rail_vid[r];
      m_sweep_temp[(sweep%PREFIX_RING)*N_RAIL+r] = rail_temp[r];
      m_sweep_tvalid[(sweep%PREFIX_RING)*N_RAIL+r] = rail_temp_valid[r];
    end
    b = m_boundary[m_drain_win%WIN_RING];
    if (m_drain_win >= m_tick_win || b < 0) return;
    close = mdl_sweep_after(b);
    if (close < m_start_sweep[m_drain_win%WIN_RING]) close = m_start_sweep[m_drain_win%WIN_RING];
    if (sweep <= close) return;
    if (m_report_win < m_drain_win) begin
      // Processing of the window before is still running
      if (sweep == close + 1) m_deferred = m_deferred + 1;
      return;
    end
    m_flip_sweep[m_drain_win%WIN_RING] = sweep;
    m_drain_win = m_drain_win + 1;
    m_start_sweep[m_drain_win%WIN_RING] = sweep;
  endtask

  task automatic model_sweep_end();
    int sweep;
    sweep = mc / SWEEP_CYCLES;
    for (int d = 0; d < N_DOM; d++) begin
      for (int s = 0; s < N_SLOT; s++) begin
        m_prefix[pidx(sweep+1, d, s)] = m_prefix[pidx(sweep, d, s)] + m_acc[aidx(sweep, d, s)];
        m_acc[aidx(sweep, d, s)] = 0;
      end
    end
    for (int d = 0; d < N_RET; d++) begin
      m_ret_prefix[ridx(sweep+1, d)] = m_ret_prefix[ridx(sweep, d)] + m_ret_acc[racc(sweep, d)];
      m_ret_acc[racc(sweep, d)] = 0;
    end
    m_sweeps_done = sweep + 1;
  endtask

  // Window energies of window n from its sweeps and its flip-cycle buckets
  task automatic model_window_energy(input int n, output longint unsigned pkg);
    int first;
    int last;
    int f;
    int rail;
    int kind;
    logic [N_SLOT-1:0][63:0] count;
    logic [7:0] addr;
    first = m_start_sweep[n%WIN_RING];
    last = m_flip_sweep[n%WIN_RING];
    f = last % PREFIX_RING;
    pkg = 0;
    m_ret_ops = 0;
    for (int d = 0; d < N_DOM; d++) begin
      m_ret_term[d] = 0;
      if (d < N_RET) begin
        m_ret_term[d] = mdl_ret_energy(
            m_ret_prefix[ridx(last, d)] - m_ret_prefix[ridx(first, d)], ret_leak[dom_kind(d)]);
        if (m_ret_prefix[ridx(last, d)] != m_ret_prefix[ridx(first, d)]) m_ret_ops = m_ret_ops + 1;
      end
    end
    for (int d = 0; d < N_DOM; d++) begin
      kind = int'(dom_kind(d));
      rail = dom_rail(d);
      for (int s = 0; s < N_SLOT; s++)
      count[s] = m_prefix[pidx(last, d, s)] - m_prefix[pidx(first, d, s)];
      if (count[SLOT_LEAK] > m_tick_worst) m_tick_worst = count[SLOT_LEAK];
      if (d < N_RET && m_ret_prefix[ridx(last, d)] - m_ret_prefix[ridx(first, d)] > m_tick_worst)
        m_tick_worst = m_ret_prefix[ridx(last, d)] - m_ret_prefix[ridx(first, d)];
      addr = mdl_leak_addr(
          kind,
          m_sweep_vid[f*N_RAIL+rail],
          m_sweep_temp[f*N_RAIL+rail],
          m_sweep_tvalid[f*N_RAIL+rail]
      );
      m_energy[d] = mdl_dom_energy(count, act_weight[kind], leak_mem[addr]) + m_ret_term[d];
      pkg = pkg + m_energy[d];

      // Terms in issue order under the settings before and after a live write
      for (int i = 0; i < N_SLOT; i++) begin
        m_term_new[d*N_SLOT+i] = dom_term(i, count, act_weight[kind], leak_mem[addr]);
        m_term_old[d*N_SLOT+i] = dom_term(i, count, live_old_weight[kind], live_old_leak[addr]);
      end
    end
  endtask

  // Term i of a domain in issue order: classes 2, 3, 0, 1, then leakage
  function automatic longint unsigned dom_term(input int i, input logic [N_SLOT-1:0][63:0] count,
                                               input logic [N_CLASS-1:0][WEIGHT_W-1:0] weight,
                                               input logic [LEAK_W-1:0] leak);
    int c;
    if (i == N_CLASS) return mdl_sat_count(count[SLOT_LEAK], LEAK_COUNT_W) * longint'(leak);
    c = (i < 2) ? i + 2 : i - 2;
    return (mdl_sat_count(count[c], CLASS_COUNT_W) * longint'(weight[c])) >> 4;
  endfunction

  // Weights and table written during processing: domains before some domain
  // d0 use the old settings and domains after d0 + 1 the new ones. The terms
  // of d0 and d0 + 1, whose operations may be in flight, may each take either.
  task automatic model_live_split(input int n, inout longint unsigned pkg);
    longint unsigned target;
    longint unsigned base;
    longint unsigned sum;
    int found_dom;
    int found_mask;
    int span;
    target = pkg_energy - m_pkg_run;
    found_dom = -1;
    found_mask = 0;
    for (int d0 = 0; d0 < N_DOM && found_dom < 0; d0++) begin
      base = 0;
      for (int d = 0; d < N_DOM; d++) base = base + m_ret_term[d];
      for (int d = 0; d < N_DOM; d++)
      for (int i = 0; i < N_SLOT; i++)
      if (d < d0) base = base + m_term_old[d*N_SLOT+i];
      else if (d > d0 + 1) base = base + m_term_new[d*N_SLOT+i];
      span = (d0 + 1 < N_DOM) ? 2 * N_SLOT : N_SLOT;
      for (int mask = 0; mask < (1 << span) && found_dom < 0; mask++) begin
        sum = base;
        for (int i = 0; i < span; i++)
        sum = sum + (mask[i] ? m_term_old[d0*N_SLOT+i] : m_term_new[d0*N_SLOT+i]);
        if (sum == target) begin
          found_dom  = d0;
          found_mask = mask;
        end
      end
    end
    if (found_dom < 0) begin
      fail_check($sformatf(
                 "window %0d with a live write: energy %0d matches no mix of old and new settings",
                 n,
                 target
                 ));
      return;
    end
    pkg = 0;
    for (int d = 0; d < N_DOM; d++) begin
      m_energy[d] = m_ret_term[d];
      for (int i = 0; i < N_SLOT; i++) begin
        if (d < found_dom) m_energy[d] = m_energy[d] + m_term_old[d*N_SLOT+i];
        else if (d > found_dom + 1) m_energy[d] = m_energy[d] + m_term_new[d*N_SLOT+i];
        else if (found_mask[(d-found_dom)*N_SLOT+i])
          m_energy[d] = m_energy[d] + m_term_old[d*N_SLOT+i];
        else m_energy[d] = m_energy[d] + m_term_new[d*N_SLOT+i];
      end
      pkg = pkg + m_energy[d];
    end
    live_splits = live_splits + 1;
  endtask

  // A power strobe: the oldest flipped window is reported
  task automatic model_report();
    longint unsigned pkg;
    longint unsigned suffix;
    int n;
    int first_kept;
    n = m_report_win;
    if (n >= m_drain_win) begin
      fail_check($sformatf("power strobe for window %0d before its flip", n));
      return;
    end
    model_window_energy(n, pkg);
    if (live_pending && live_window == n) begin
      model_live_split(n, pkg);
      live_pending = 1'b0;
    end
    check_eq($sformatf(
             "window %0d (code %0d, sweeps %0d..%0d) package power",
             n,
             m_code[n%WIN_RING],
             m_start_sweep[n%WIN_RING],
             m_flip_sweep[n%WIN_RING] - 1
             ), mdl_pkg_power(pkg, m_code[n%WIN_RING]), pkg_power);

    // Five operations per domain, and one more for each domain with retained
    // ticks in the window
    check_eq($sformatf("window %0d estimation operations", n), N_DOM * N_SLOT + m_ret_ops,
             est_grants);
    if (m_ret_ops > 0) m_ret_windows = m_ret_windows + 1;
    if (mc - proc_start > proc_worst) proc_worst = mc - proc_start;

    // A clear during processing drops the domains updated before it
    first_kept = 0;
    if (m_clear_pending && !m_clear_exact) begin
      first_kept = -1;
      for (int d0 = N_DOM; d0 >= 0; d0--) begin
        suffix = 0;
        for (int d = d0; d < N_DOM; d++) suffix = suffix + m_energy[d];
        if (suffix == pkg_energy && first_kept < 0) first_kept = d0;
      end
      if (first_kept < 0) begin
        fail_check($sformatf(
                   "window %0d after a clear: package energy %0d is no suffix sum", n, pkg_energy));
        first_kept = 0;
      end
    end
    for (int d = first_kept; d < N_DOM; d++) begin
      m_dom_run[d] = m_dom_run[d] + m_energy[d];
      m_pkg_run = m_pkg_run + m_energy[d];
    end
    m_clear_pending = 1'b0;
    check_eq($sformatf("window %0d package energy", n), m_pkg_run, pkg_energy);
    m_report_win = n + 1;
    m_last_valid_cycle = mc;
    m_windows_checked = m_windows_checked + 1;
  endtask

  // Snapshot: the value before or after the update of the window in processing
  task automatic model_snapshot();
    if (energy_sel_wr) begin
      snap_open = 1'b1;
      snap_req_cycle = mc;
      snap_dom = int'(energy_sel);
      snap_before = (snap_dom < N_DOM) ? m_dom_run[snap_dom] : 0;
      snap_window = m_report_win;
      return;
    end
    if (!snap_open) return;
    if (mc == snap_req_cycle + 1 && energy_snap_valid)
      fail_check("snapshot valid in the cycle after its request");
    else if (energy_snap_valid && mc - snap_req_cycle > SNAP_BOUND)
      fail_check($sformatf("snapshot ready %0d cycles after its request", mc - snap_req_cycle));
    if (mc > snap_req_cycle + 1 && energy_snap_valid) begin
      snap_open = 1'b0;
      if (m_clear_pending) return;
      if (snap_dom >= N_DOM) begin
        check_eq($sformatf("snapshot of domain number %0d", snap_dom), 0, energy_snap);
      end else if (snap_window == m_report_win) begin
        // No report since the request: before, or after the update in flight
        if (energy_snap != snap_before) begin
          snap_verify_later(snap_dom, energy_snap, snap_before);
        end else pass_check();
      end else begin
        if (energy_snap == snap_before || energy_snap == m_dom_run[snap_dom]) pass_check();
        else
          fail_check($sformatf(
                     "snapshot of domain %0d: expected %0d or %0d, seen %0d",
                     snap_dom,
                     snap_before,
                     m_dom_run[snap_dom],
                     energy_snap
                     ));
      end
      snaps_checked = snaps_checked + 1;
    end else if (mc >= snap_req_cycle + SNAP_BOUND) begin
      fail_check($sformatf("snapshot of domain %0d not ready in time", snap_dom));
      snap_open = 1'b0;
    end
  endtask

  // A snapshot that may hold the update of the window now in processing is
  // checked when that window is reported.
  int              late_dom;
  longint unsigned late_seen;
  longint unsigned late_before;
  logic            late_open;
  int              late_window;

  task automatic snap_verify_later(input int dom, input longint unsigned seen,
                                   input longint unsigned prior);
    late_open   = 1'b1;
    late_dom    = dom;
    late_seen   = seen;
    late_before = prior;
    late_window = m_report_win;
  endtask

  task automatic model_late_check();
    if (!late_open || m_report_win <= late_window) return;
    late_open = 1'b0;
    if (late_seen == m_dom_run[late_dom]) pass_check();
    else
      fail_check($sformatf(
                 "snapshot of domain %0d: expected %0d or %0d, seen %0d",
                 late_dom,
                 late_before,
                 m_dom_run[late_dom],
                 late_seen
                 ));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      late_open = 1'b0;
    end else begin
      if (mc == 0) begin
        m_code[0] = mdl_window_code(window_log2);
        check_eq("package energy in cycle 0", 0, pkg_energy);
        check_eq("package power in cycle 0", 0, pkg_power);
        check_eq("snapshot valid in cycle 0", 0, energy_snap_valid);
      end
      if (mc % SWEEP_CYCLES == 0) model_sweep_start();
      model_count();
      model_ticks();
      if (pkg_power_valid) begin
        model_report();
        model_late_check();
      end
      model_snapshot();
      if (energy_clear) begin
        for (int d = 0; d < N_DOM; d++) m_dom_run[d] = 0;
        m_pkg_run = 0;
        // Exact when no window can be in processing
        m_clear_exact = (m_report_win == m_drain_win);
        m_clear_pending = !m_clear_exact;
        late_open = 1'b0;
      end
      if (mc % SWEEP_CYCLES == SWEEP_CYCLES - 1) model_sweep_end();
      mc = mc + 1;
    end
  end

  // Estimation grants and cycles of the window in processing, from its flip
  always @(posedge clk) begin
    if (!rst_n || u_dut.flip) begin
      est_grants = 0;
      proc_start = mc;
    end else if (est_req && dp_gnt[DP_EST]) begin
      est_grants = est_grants + 1;
    end
  end

  // Flip spacing and the wait of each estimation request for its grant
  always @(posedge clk) begin
    if (!rst_n) begin
      flip_last = -1;
      est_held  = 0;
    end else begin
      if (u_dut.flip) begin
        if (flip_last >= 0 && mc - flip_last > flip_gap_worst) flip_gap_worst = mc - flip_last;
        flip_last = mc;
      end
      if (est_req && est_held > est_wait_worst) est_wait_worst = est_held;
      est_held = (est_req && !dp_gnt[DP_EST]) ? est_held + 1 : 0;
    end
  end

  // Package energy outside processing and after a clear
  logic clear_seen;
  always @(posedge clk) begin
    if (rst_n && clear_seen && !m_clear_pending)
      check_eq("package energy in the cycle after a clear", m_pkg_run, pkg_energy);
    clear_seen <= rst_n && energy_clear;
  end

  // ===========================================================================
  // Activity, domain state, rail VID and temperature
  // ===========================================================================
  // A core or L2 is down in OFF, FAULT, RET and R_LOST, and retained by its
  // coin (always in RET, never in R_LOST); the other domains have no
  // retention
  int               ret_rate;
  logic [N_DOM-1:0] ret_coin;

  task automatic set_ret_inputs();
    for (int d = 0; d < N_DOM; d++) begin
      dom_down[d] = dom_state[d] == SEQ_OFF || dom_state[d] == SEQ_FAULT
          || dom_state[d] == SEQ_RET || dom_state[d] == SEQ_R_LOST;
      dom_ret[d] = d < N_RET && dom_state[d] != SEQ_R_LOST && (dom_state[d] == SEQ_RET || ret_coin[d]);
    end
  endtask

  task automatic random_ret_leak();
    for (int k = 0; k < N_BE_KIND; k++)
      ret_leak[k] = (chance(100) != 0) ? '1 : LEAK_W'($urandom >> $urandom_range(31, 16));
  endtask

  int                       act_rate;
  int                       act_boundary_rate;
  int                       state_rate;
  int                       vid_rate;
  int                       temp_rate;
  logic                     boundary_near;
  logic [N_DOM*N_CLASS-1:0] activity_flat;
  int                       rate;
  logic [             31:0] bytes;

  // Pulses are dense in a boundary tick cycle and in the closing sweep after it
  always @(negedge clk) begin
    boundary_near = (tick_phase == tick_period - 1 &&
                     m_tick_count == mdl_window_ticks(m_code[m_tick_win%WIN_RING]) - 1) ||
        (mc - m_last_boundary <= SWEEP_CYCLES + 2);
    // One random word per domain, a byte per class, against the rate in 1/256
    rate = ((boundary_near ? act_boundary_rate : act_rate) * 256 + 999) / 1000;
    activity_flat = '0;
    if (rate > 0) begin
      for (int d = 0; d < N_DOM; d++) begin
        bytes = $urandom;
        for (int c = 0; c < N_CLASS; c++) activity_flat[d*N_CLASS+c] = int'(bytes[8*c+:8]) < rate;
      end
    end
    activity = activity_flat;
    if (state_rate > 0) begin
      for (int d = 0; d < N_DOM; d++) begin
        if (chance(state_rate) != 0) begin
          dom_state[d] = random_state();
          ret_coin[d]  = chance(ret_rate) != 0;
        end
      end
    end
    set_ret_inputs();
    if (vid_rate > 0 || temp_rate > 0) begin
      for (int r = 0; r < N_RAIL; r++) begin
        if (chance(vid_rate) != 0) rail_vid[r] = VID_W'($urandom);
        if (chance(temp_rate) != 0) begin
          rail_temp[r] = TEMP_W'($urandom);
          rail_temp_valid[r] = chance(800) != 0;
        end
      end
    end
  end

  function automatic seq_state_e random_state();
    case ($urandom_range(
        5, 0
    ))
      0: return SEQ_OFF;
      1, 2: return SEQ_RUN;
      3: return seq_state_e'($urandom_range(31, 0));
      4: return (chance(500) != 0) ? SEQ_RET : seq_state_e'($urandom_range(24, 20));
      default: return seq_state_e'($urandom_range(19, 0));
    endcase
  endfunction

  // ===========================================================================
  // Client protocol: a request holds its operation until granted
  // ===========================================================================
  logic   req_waiting;
  dp_op_t op_waiting;
  always @(posedge clk) begin
    if (!rst_n) begin
      req_waiting <= 1'b0;
    end else begin
      if (req_waiting && (!est_req || est_op != op_waiting))
        fail_check("estimation request dropped or changed before its grant");
      req_waiting <= est_req && !dp_gnt[DP_EST];
      op_waiting  <= est_op;
      if (leak_rd_en === 1'bx || est_req === 1'bx || pkg_power_valid === 1'bx)
        fail_check("unknown control output");
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic random_weights();
    logic [N_KIND*N_CLASS*WEIGHT_W-1:0] flat;
    for (int i = 0; i < N_KIND * N_CLASS; i++)
      flat[i*WEIGHT_W+:WEIGHT_W] = (chance(100) != 0) ? '1 :
          WEIGHT_W'($urandom >> $urandom_range(31, 20));
    act_weight = flat;
  endtask

  task automatic random_leak();
    for (int i = 0; i < LEAK_DEPTH; i++)
      leak_mem[i] = (chance(50) != 0) ? '1 : LEAK_W'($urandom >> $urandom_range(31, 16));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
  endtask

  // Waits for n reports; weights, table and clear change only between the
  // report of a window and the boundary of the next, when nothing processes.
  task automatic run_windows(input int n, input int change_rate, input int clear_rate);
    int target;
    int guard;
    target = m_report_win + n;
    guard  = 0;
    while (m_report_win < target && guard < 400000) begin
      @(negedge clk);
      guard = guard + 1;
      energy_clear = 1'b0;
      if (m_last_valid_cycle == mc - 1 && m_report_win == m_drain_win
          && m_tick_win == m_report_win) begin
        if (chance(change_rate) != 0) begin
          random_weights();
          random_leak();
          random_ret_leak();
        end
        if (chance(clear_rate) != 0) energy_clear = 1'b1;
      end
    end
    energy_clear = 1'b0;
    if (m_report_win < target)
      fail_check($sformatf("only %0d of %0d windows reported", n - (target - m_report_win), n));
  endtask

  // Snapshots at random times
  int snap_rate;
  int snap_next_dom;
  always @(negedge clk) begin
    energy_sel_wr = 1'b0;
    if (rst_n && snap_next_dom >= 0) begin
      energy_sel_wr = 1'b1;
      energy_sel    = DOM_W'(snap_next_dom);
      snap_next_dom = -1;
    end else if (rst_n && chance(snap_rate) != 0) begin
      energy_sel_wr = 1'b1;
      energy_sel = (chance(100) != 0) ? DOM_W'($urandom_range(31, N_DOM)) :
          DOM_W'($urandom_range(N_DOM - 1, 0));
    end
  end

  // Tick period that keeps a window near the given number of cycles
  function automatic int period_for(input int code, input int cycles);
    int p;
    p = cycles / mdl_window_ticks(code);
    return (p < 2) ? 2 : p;
  endfunction

  task automatic set_traffic(input int act, input int boundary, input int state, input int rail);
    act_rate = act;
    act_boundary_rate = boundary;
    state_rate = state;
    vid_rate = rail;
    temp_rate = rail;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_windows();
    test_name = "windows";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(300, 1000, 2, 5);
    be_load = 0;
    other_client = 0;
    for (int k = 0; k <= (SHORT ? 5 : WINDOW_CODE_MAX); k++) begin
      window_log2 = 4'(k);
      tick_period = period_for(k, SHORT ? 450 : 900);
      run_windows(1, 0, 0);
      random_weights();
      random_leak();
      run_windows(SHORT ? 1 : ((k < 6) ? 3 : 2), 300, 0);
    end
    if (SHORT) return;
    window_log2 = 4'($urandom_range(15, 9));
    tick_period = 2;
    run_windows(2, 0, 0);
  endtask

  task automatic test_every_cycle();
    test_name = "every_cycle";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(1000, 1000, 0, 0);
    for (int d = 0; d < N_DOM; d++) dom_state[d] = SEQ_RUN;
    act_weight = '1;
    for (int i = 0; i < LEAK_DEPTH; i++) leak_mem[i] = '1;
    window_log2 = 4'd1;
    tick_period = SHORT ? 20 : 40;
    run_windows(SHORT ? 2 : 4, 0, 0);
    if (SHORT) return;
    window_log2 = 4'd5;
    tick_period = 1;
    run_windows(4, 0, 0);
  endtask

  task automatic test_random(input int windows);
    test_name = "random";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(200, 900, 20, 20);
    other_client = 300;
    be_load = 100;
    snap_rate = 20;
    for (int i = 0; i < windows; i++) begin
      window_log2 = 4'($urandom_range(2, 0));
      tick_period = $urandom_range(60, 30);
      set_traffic($urandom_range(1000, 0), 1000, $urandom_range(50, 0), 20);
      run_windows(1, 500, 100);
    end
    snap_rate = 0;
  endtask

  // A saturated break-even client starves estimation across boundaries
  task automatic test_full_datapath();
    test_name = "full_datapath";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(400, 1000, 10, 10);
    window_log2 = 4'd0;
    tick_period = 40;
    other_client = 0;
    snap_rate = 10;
    for (int i = 0; i < (SHORT ? 1 : 4); i++) begin
      wait_boundary();
      step(10);
      be_load = 1000;
      step($urandom_range(900, 700));
      be_load = 0;
      run_windows(2, 0, 0);
    end
    snap_rate = 0;
    check_eq("deferred flips seen", 1, m_deferred > 0);
  endtask

  // Break-even requests in every cycle and the capping client requesting in
  // every cycle. At 480 cycles per tick no flip is deferred and each window
  // holds exactly its N ticks, so the package energy grows by 27 x 16 EU of
  // leakage per window of code 0 with every leakage entry at 1 and no
  // activity. At 48 and 24 cycles per tick and at one tick per cycle the
  // flips are deferred, and at 24 boundaries merge, within the bounds of the
  // flip deferral rule, and the model checks that every tick and event lands
  // in exactly one window.
  localparam int PROC_BOUND = 3681;
  localparam int FLIP_GAP_BOUND = 3789;
  localparam int TICK_BOUND = 4204;
  localparam int EST_WAIT_BOUND = 22;

  task automatic storm_bounds(input string label, input int deferred_before);
    $display("MEASURE power_est storm %s: processing %0d cycles, flip gap %0d cycles, %0d ticks, grant wait %0d cycles, %0d deferred flips",
             label, proc_worst, flip_gap_worst, m_tick_worst, est_wait_worst,
             m_deferred - deferred_before);
    check_eq($sformatf("%s: processing within %0d cycles", label, PROC_BOUND), 1,
             proc_worst <= PROC_BOUND);
    check_eq($sformatf("%s: estimation grant within %0d cycles", label, EST_WAIT_BOUND), 1,
             est_wait_worst <= EST_WAIT_BOUND);
    check_eq($sformatf("%s: window ticks at most %0d", label, TICK_BOUND), 1,
             m_tick_worst <= TICK_BOUND);
  endtask

  task automatic storm_reset_measures();
    proc_worst     = 0;
    flip_gap_worst = 0;
    m_tick_worst   = 0;
    est_wait_worst = 0;
  endtask

  task automatic test_storm();
    longint unsigned energy_before;
    int deferred_before;
    int merged_before;
    int windows;
    test_name = "storm";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(0, 0, 0, 0);
    for (int d = 0; d < N_DOM; d++) dom_state[d] = SEQ_RUN;
    ret_coin = '0;
    set_ret_inputs();
    for (int i = 0; i < LEAK_DEPTH; i++) leak_mem[i] = 16'd1;
    window_log2 = 4'd0;
    tick_period = 480;
    be_load = 0;
    other_client = 0;
    run_windows(2, 0, 0);

    // Nominal tick rate: no deferral, exact leakage per window
    windows = SHORT ? 2 : 4;
    be_load = 1000;
    other_client = 1000;
    storm_reset_measures();
    deferred_before = m_deferred;
    energy_before = pkg_energy;
    run_windows(windows, 0, 0);
    check_eq("storm at 480 cycles per tick: package energy", energy_before + longint'(
             windows * N_DOM * mdl_window_ticks(0)), pkg_energy);
    check_eq("storm at 480 cycles per tick: deferred flips", deferred_before, m_deferred);
    storm_bounds("at 480 cycles per tick", deferred_before);

    // Fast ticks: deferred flips with activity in every class
    set_traffic(500, 1000, 0, 0);
    random_weights();
    random_leak();
    tick_period = 48;
    storm_reset_measures();
    deferred_before = m_deferred;
    for (int i = 0; i < (SHORT ? 3 : 10); i++) begin
      window_log2 = 4'($urandom_range(2, 0));
      run_windows(1, 0, 0);
    end
    check_eq("storm at 48 cycles per tick: deferred flips seen", 1, m_deferred > deferred_before);
    check_eq($sformatf("storm at 48 cycles per tick: flip gap within %0d cycles", FLIP_GAP_BOUND),
             1, flip_gap_worst <= FLIP_GAP_BOUND);
    storm_bounds("at 48 cycles per tick", deferred_before);

    // Windows far shorter than the processing: boundaries merge
    merged_before = m_merged;
    window_log2 = 4'd0;
    tick_period = 24;
    storm_reset_measures();
    deferred_before = m_deferred;
    run_windows(SHORT ? 3 : 6, 0, 0);
    check_eq("storm at 24 cycles per tick: merged boundaries seen", 1, m_merged > merged_before);
    check_eq($sformatf("storm at 24 cycles per tick: flip gap within %0d cycles", FLIP_GAP_BOUND),
             1, flip_gap_worst <= FLIP_GAP_BOUND);
    storm_bounds("at 24 cycles per tick", deferred_before);

    // The longest window at one tick per cycle, where its ticks come closest
    // to the 13-bit field
    if (!SHORT) begin
      window_log2 = 4'd8;
      tick_period = 1;
      run_windows(1, 0, 0);
      storm_reset_measures();
      deferred_before = m_deferred;
      run_windows(3, 0, 0);
      storm_bounds("of 4096-tick windows at one tick per cycle", deferred_before);
    end
    be_load = 0;
    other_client = 0;
    window_log2 = 4'd0;
    tick_period = 40;
  endtask

  task automatic wait_boundary();
    int seen;
    seen = m_tick_win;
    while (m_tick_win == seen) @(negedge clk);
  endtask

  task automatic test_clear();
    test_name = "clear";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(300, 1000, 5, 5);
    window_log2 = 4'd0;
    tick_period = 40;
    be_load = 0;
    run_windows(SHORT ? 1 : 2, 0, 1000);
    run_windows(1, 0, 0);
    // Clear at random points, also during processing
    for (int i = 0; i < (SHORT ? 2 : 12); i++) begin
      step($urandom_range(700, 1));
      energy_clear = 1'b1;
      step(1);
      energy_clear = 1'b0;
      run_windows(1, 0, 0);
    end
  endtask

  // Weights and table written while a window is processed
  task automatic test_live_settings(input int windows);
    test_name = "live_settings";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(600, 1000, 5, 5);
    window_log2 = 4'd0;
    tick_period = 40;
    be_load = 150;
    for (int i = 0; i < windows; i++) begin
      while (m_drain_win == m_report_win) @(negedge clk);
      step($urandom_range(180, 0));
      if (m_drain_win > m_report_win && !live_pending && !m_clear_pending) begin
        live_old_weight = act_weight;
        for (int a = 0; a < LEAK_DEPTH; a++) live_old_leak[a] = leak_mem[a];
        live_window  = m_report_win;
        live_pending = 1'b1;
        random_weights();
        random_leak();
      end
      run_windows(1, 0, 0);
    end
    be_load = 0;
  endtask

  // Reset in mid-traffic, with activity and a snapshot in the first cycle after
  task automatic test_reset();
    test_name = "reset";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(500, 1000, 10, 10);
    window_log2 = 4'd0;
    tick_period = 35;
    be_load = 200;
    for (int i = 0; i < (SHORT ? 1 : 10); i++) begin
      run_windows(1, 0, 0);
      step($urandom_range(600, 1));
      rst_n = 1'b0;
      step($urandom_range(3, 1));
      rst_n = 1'b1;
      snap_rate = 1000;
      step(1);
      snap_rate = 0;
      run_windows(2, 0, 0);
    end

    // Reset lands 0 to 2 cycles after a chosen result of a window, while
    // the energy update of that domain is in its pipeline
    for (int i = 0; i < (SHORT ? 2 : 8); i++) begin
      int results;
      int target;
      target  = (i % 2 == 0) ? N_DOM * N_SLOT : $urandom_range(N_DOM * N_SLOT, 1);
      results = 0;
      while (m_drain_win == m_report_win) step(1);
      while (results < target) begin
        step(1);
        if (dp_res_valid[DP_EST]) results = results + 1;
      end
      step($urandom_range(2, 0));
      rst_n = 1'b0;
      step(1);
      rst_n = 1'b1;
      snap_rate = 1000;
      step(1);
      snap_rate = 0;
      run_windows(2, 0, 0);
    end
  endtask

  // Every core and L2 retained for whole windows, with no activity: each
  // window energy is the window's ticks times the retention leakage of the
  // kind. One window then runs with retention off again.
  task automatic test_retention();
    longint unsigned run_before[N_DOM];
    int ticks;
    test_name = "retention";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(0, 0, 0, 0);
    be_load = 0;
    other_client = 0;
    window_log2 = 4'd0;
    // At 480 cycles per tick every window holds exactly its 16 ticks
    tick_period = 480;
    ret_leak[0] = 16'h0123;
    ret_leak[1] = 16'hF00D;
    for (int d = 0; d < N_DOM; d++) dom_state[d] = (d < N_RET) ? SEQ_RET : SEQ_OFF;
    set_ret_inputs();
    run_windows(2, 0, 0);
    for (int d = 0; d < N_DOM; d++) run_before[d] = m_dom_run[d];
    proc_worst = 0;
    run_windows(1, 0, 0);
    ticks = mdl_window_ticks(0);
    for (int d = 0; d < N_DOM; d++) begin
      snap_next_dom = d;
      step(SNAP_BOUND + 2);
      check_eq($sformatf("retained window of domain %0d", d),
               run_before[d] + ((d < N_RET) ? longint'(ticks) * longint'(ret_leak[dom_kind(d)]) : 0),
               energy_snap);
    end
    $display("COVER processing of a window with 20 retained domains %0d cycles", proc_worst);
    check_eq("processing of a window with 20 retained domains within 270 cycles", 1,
             proc_worst <= 270);

    // Down without retention, and retention while powered, leak nothing
    for (int d = 0; d < N_RET; d++) begin
      dom_state[d] = (d % 2 == 0) ? SEQ_OFF : SEQ_X_SEG;
      ret_coin[d]  = 1'b1;
    end
    for (int d = 0; d < N_RET; d++) if (d % 4 == 0) ret_coin[d] = 1'b0;
    for (int d = 0; d < N_RET; d++) if (d % 2 == 0 && ret_coin[d]) dom_state[d] = SEQ_R_LOST;
    set_ret_inputs();
    run_windows(1, 0, 0);
    for (int d = 0; d < N_DOM; d++) run_before[d] = m_dom_run[d];
    proc_worst = 0;
    run_windows(1, 0, 0);
    for (int d = 0; d < N_DOM; d++) begin
      snap_next_dom = d;
      step(SNAP_BOUND + 2);
      check_eq($sformatf("window of domain %0d neither leaking nor retained", d), run_before[d],
               energy_snap);
    end
    check_eq("operations of a window without retained ticks", N_DOM * N_SLOT, est_grants);
    check_eq("processing without retained ticks within 230 cycles", 1, proc_worst <= 230);
    for (int d = 0; d < N_DOM; d++) ret_coin[d] = 1'b0;
    for (int d = 0; d < N_DOM; d++) dom_state[d] = SEQ_RUN;
    set_ret_inputs();
  endtask

  // Every class of every domain pulses in every cycle of a 4096-tick window
  // with all weights and leakage entries at their maximum, so every class
  // count saturates at 2^22 - 1 and every E[d] is 2^32 EU or more: the high
  // half of the domain and package adds then carries a window energy bit.
  // That takes 4.3 million cycles, which only Verilator runs within its
  // time. Icarus would take many minutes, so it runs the same stimulus with
  // 4 cycles per tick, where no count saturates and E[d] stays below 2^32.
  task automatic test_big_window();
    int guard;
    longint unsigned raw;
    test_name = "big_window";
    $display("TEST %s from cycle %0d", test_name, cyc);
    set_traffic(1000, 1000, 0, 0);
    be_load = 0;
    other_client = 0;
    for (int d = 0; d < N_DOM; d++) dom_state[d] = SEQ_RUN;
    act_weight = '1;
    for (int i = 0; i < LEAK_DEPTH; i++) leak_mem[i] = '1;
    window_log2 = 4'd8;

    // At 1040 cycles per tick the 4095 ticks after the first alone span more
    // than 2^22 cycles
    tick_period = BIG_RUN ? 1040 : 4;
    do_reset();
    guard = 0;
    while (m_report_win < 1 && guard < WATCHDOG_CYCLES) begin
      step(1);
      guard = guard + 1;
    end
    check_eq("windows reported", 1, m_report_win);
    check_eq("high half of the window energy of domain 0", BIG_RUN ? 1 : 0, m_energy[0] >> 32);
    raw = m_prefix[pidx(m_flip_sweep[0], 0, 0)] - m_prefix[pidx(m_start_sweep[0], 0, 0)];
    check_eq("class 0 events of domain 0 beyond the count's saturation", BIG_RUN ? 1 : 0,
             raw > 64'((1 << CLASS_COUNT_W) - 1));

    // Every domain counter, read through the snapshot while nothing processes
    set_traffic(0, 0, 0, 0);
    for (int d = 0; d < N_DOM; d++) begin
      snap_next_dom = d;
      step(SNAP_BOUND + 2);
      check_eq("snapshot valid", 1, energy_snap_valid);
      check_eq($sformatf("snapshot of domain %0d", d), m_dom_run[d], energy_snap);
    end
    check_eq("package energy after the window", m_pkg_run, pkg_energy);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    void'($urandom(seed));
    n_pass = 0;
    n_fail = 0;
    n_reports = 0;
    cyc = 0;
    test_name = "init";
    $display("TEST %s from cycle %0d", test_name, cyc);
    m_windows_checked = 0;
    m_deferred = 0;
    m_merged = 0;
    snaps_checked = 0;
    live_pending = 1'b0;
    live_splits = 0;
    rst_n = 1'b0;
    tick_period = 40;
    window_log2 = 4'd0;
    energy_clear = 1'b0;
    energy_sel = '0;
    energy_sel_wr = 1'b0;
    snap_rate = 0;
    snap_next_dom = -1;
    be_load = 0;
    other_client = 0;
    be_ctx_next = 0;
    be_req = 1'b0;
    be_req_ctx = '0;
    be_shadow = '0;
    other_req = 1'b0;
    other_op = '0;
    set_traffic(0, 0, 0, 0);
    activity = '0;
    for (int d = 0; d < N_DOM; d++) dom_state[d] = SEQ_RUN;
    rail_vid = '0;
    rail_temp = '0;
    rail_temp_valid = '0;
    random_weights();
    random_leak();
    random_ret_leak();
    ret_rate = 300;
    ret_coin = '0;
    set_ret_inputs();
    m_ret_windows = 0;
    proc_worst = 0;
    flip_gap_worst = 0;
    m_tick_worst = 0;
    est_wait_worst = 0;
    step(2);
    do_reset();

    if (BIG_WINDOW) begin
      test_big_window();
    end else begin
      test_windows();
      test_every_cycle();
      test_full_datapath();
      test_clear();
      if (LIVE_SETTINGS) test_live_settings(SHORT ? 2 : 12);
      test_reset();
      test_random(SHORT ? 2 : 30);
      test_retention();
      test_storm();
    end

    $display("COVER windows checked %0d, deferred flips %0d, merged boundaries %0d, snapshots checked %0d",
             m_windows_checked, m_deferred, m_merged, snaps_checked);
    $display("COVER windows with settings written during processing %0d", live_splits);
    $display("COVER windows with retained ticks %0d, longest processing %0d cycles", m_ret_windows,
             proc_worst);
    if (!BIG_WINDOW) check_eq("windows with retained ticks seen", 1, m_ret_windows > 4);
    $display("RESULT power_est: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
