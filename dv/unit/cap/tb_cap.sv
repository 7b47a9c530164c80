// =============================================================================
// tb_cap.sv : power cap, thermal limit and throttle testbench
// =============================================================================

`timescale 1ns / 100ps

// With LIVE_TABLES set, the P-state words also change under a waiting SCALE
// request (tb_cap_live)
module tb_cap #(
    parameter logic LIVE_TABLES = 1'b0
);
  import pnc_pkg::*;
  import pnc_model_cap_pkg::*;

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int MAX_REPORTS = 40;
  localparam int SEED_DEFAULT = 20262;
`ifdef __ICARUS__
  // Icarus runs a shorter selection to stay near a minute
  localparam logic SHORT = 1'b1;
`else
  localparam logic SHORT = 1'b0;
`endif

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================
  logic                                     clk;
  logic                                     rst_n;
  logic                                     tick;
  logic                                     cap_en;
  logic     [      N_PLL-1:0]               cap_pll_mask;
  logic     [           15:0]               power_limit;
  logic     [           11:0]               pi_kp;
  logic     [           11:0]               pi_ki;
  logic     [            7:0]               pi_band;
  logic     [     FREQ_W-1:0]               cap_min_step;
  logic     [     TEMP_W-1:0]               therm_hot;
  logic     [     TEMP_W-1:0]               therm_hyst;
  logic     [     TEMP_W-1:0]               therm_crit;
  logic     [      DUR_W-1:0]               therm_interval;
  logic     [   PSTATE_W-1:0]               therm_failsafe;
  logic     [    N_CLASS-1:0][         5:0] cur_weight;
  logic     [  N_CLUSTER-1:0][        11:0] cur_limit;
  logic     [           11:0]               cur_hyst;
  pstate_t  [      N_PLL-1:0][N_PSTATE-1:0] pstate;
  logic     [    POWER_W-1:0]               pkg_power;
  logic                                     pkg_power_valid;
  logic     [     N_RAIL-1:0][  TEMP_W-1:0] rail_temp;
  logic     [     N_RAIL-1:0]               rail_temp_valid;
  logic     [   N_SENSOR-1:0]               sensor_stale;
  logic     [     N_RAIL-1:0]               rail_lost;
  logic     [     N_CORE-1:0][ N_CLASS-1:0] core_activity;
  logic     [      N_PLL-1:0]               pll_relock;
  logic     [     N_RAIL-1:0][   VID_W-1:0] rail_vid;
  logic     [      N_PLL-1:0][  FREQ_W-1:0] ceiling;
  logic     [     N_RAIL-1:0][PSTATE_W-1:0] therm_pstate;
  logic     [     FRAC_W-1:0]               cap_frac;
  logic                                     cap_sat;
  logic                                     cap_hold;
  logic                                     thermal_trip;
  logic     [     N_RAIL-1:0]               therm_lost;
  logic     [  N_CLUSTER-1:0]               cluster_throttle;
  logic                                     evt_valid;
  logic     [ EVT_CODE_W-1:0]               evt_code;
  logic     [  EVT_ARG_W-1:0]               evt_arg;
  logic                                     evt_ack;
  logic                                     irq_trip;
  logic                                     irq_hot;
  logic                                     irq_cap_sat;
  logic                                     irq_stale;

  // Shared datapath
  be_coef_t [  N_BE_KIND-1:0]               be_shadow;
  logic                                     be_req;
  logic     [      CTX_W-1:0]               be_req_ctx;
  logic     [N_DP_CLIENT-1:0]               dp_req;
  dp_op_t   [N_DP_CLIENT-1:0]               dp_op;
  logic                                     cap_req;
  dp_op_t                                   cap_op;
  logic                                     other_req;
  dp_op_t                                   other_op;
  logic     [N_DP_CLIENT-1:0]               dp_gnt;
  logic     [N_DP_CLIENT-1:0]               dp_res_valid;
  logic     [     DP_R_W-1:0]               dp_res;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pnc_cap u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_tick            (tick),
      .i_cap_en          (cap_en),
      .i_cap_pll_mask    (cap_pll_mask),
      .i_power_limit     (power_limit),
      .i_pi_kp           (pi_kp),
      .i_pi_ki           (pi_ki),
      .i_pi_band         (pi_band),
      .i_cap_min_step    (cap_min_step),
      .i_therm_hot       (therm_hot),
      .i_therm_hyst      (therm_hyst),
      .i_therm_crit      (therm_crit),
      .i_therm_interval  (therm_interval),
      .i_therm_failsafe  (therm_failsafe),
      .i_cur_weight      (cur_weight),
      .i_cur_limit       (cur_limit),
      .i_cur_hyst        (cur_hyst),
      .i_pstate          (pstate),
      .i_pkg_power       (pkg_power),
      .i_pkg_power_valid (pkg_power_valid),
      .i_rail_temp       (rail_temp),
      .i_rail_temp_valid (rail_temp_valid),
      .i_sensor_stale    (sensor_stale),
      .i_rail_lost       (rail_lost),
      .i_core_activity   (core_activity),
      .i_pll_relock      (pll_relock),
      .i_rail_vid        (rail_vid),
      .o_ceiling         (ceiling),
      .o_therm_pstate    (therm_pstate),
      .o_cap_frac        (cap_frac),
      .o_cap_sat         (cap_sat),
      .o_cap_hold        (cap_hold),
      .o_thermal_trip    (thermal_trip),
      .o_therm_lost      (therm_lost),
      .o_cluster_throttle(cluster_throttle),
      .o_dp_req          (cap_req),
      .o_dp_op           (cap_op),
      .i_dp_gnt          (dp_gnt[DP_CAP]),
      .i_dp_res_valid    (dp_res_valid[DP_CAP]),
      .i_dp_res          (dp_res),
      .o_evt_valid       (evt_valid),
      .o_evt_code        (evt_code),
      .o_evt_arg         (evt_arg),
      .i_evt_ack         (evt_ack),
      .o_irq_trip        (irq_trip),
      .o_irq_hot         (irq_hot),
      .o_irq_cap_sat     (irq_cap_sat),
      .o_irq_stale       (irq_stale)
  );

  assign dp_req[DP_CAP] = cap_req;
  assign dp_op[DP_CAP]  = cap_op;
  assign dp_req[DP_EST] = other_req;
  assign dp_op[DP_EST]  = other_op;

  // The break-even client and the estimation port load the datapath on demand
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
  int    mc;
  int    n_pass;
  int    n_fail;
  int    n_reports;
  string test_name;

  task automatic pass_check();
    n_pass = n_pass + 1;
  endtask

  task automatic fail_check(input string what);
    n_fail = n_fail + 1;
    if (n_reports < MAX_REPORTS)
      $display("FAIL [%s] cycle %0d (%0d after reset): %s", test_name, cyc, mc, what);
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
      $display("RESULT cap: %0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end
  end

  // ===========================================================================
  // Time base and datapath load
  // ===========================================================================
  int tick_period;
  int tick_phase;
  int be_load;
  int other_client;
  int be_ctx_next;

  always @(posedge clk) begin
    if (tick_phase + 1 >= tick_period) tick_phase <= 0;
    else tick_phase <= tick_phase + 1;
  end

  assign tick = rst_n && (tick_phase == tick_period - 1);

  always @(negedge clk) begin
    be_req = 1'b0;
    if (be_load >= 1000 || chance(be_load) != 0) begin
      be_req = 1'b1;
      be_req_ctx = CTX_W'(be_ctx_next);
      be_ctx_next = (be_ctx_next + 1) % N_CTX;
    end
    if (dp_gnt[DP_EST] || !other_req) begin
      other_req = chance(other_client) != 0;
      other_op  = {DP_A_W'($urandom), DP_B_W'($urandom), DP_SHIFT_W'($urandom), $urandom};
    end
  end

  // ===========================================================================
  // Reference model, cycle by cycle
  // ===========================================================================
  // At each rising edge the outputs of the cycle are compared with the model
  // registers, and the model then takes the inputs of the cycle.
  localparam int HIST = 16;
  localparam int MAX_OPS = OP_SCALE + N_PLL;

  // Event slots in offer order: trip, the lost rails, stale, sat, limit
  localparam int SLOT_TRIP = 0;
  localparam int SLOT_LOST = 1;
  localparam int SLOT_STALE = SLOT_LOST + N_RAIL;
  localparam int SLOT_SAT = SLOT_STALE + 1;
  localparam int SLOT_LIMIT = SLOT_SAT + 1;
  localparam int N_SLOT = SLOT_LIMIT + 1;

  function automatic logic [EVT_CODE_W-1:0] slot_code(input int slot);
    if (slot == SLOT_TRIP) return EVT_THERM_TRIP;
    if (slot < SLOT_STALE) return EVT_SENSOR_LOST;
    if (slot == SLOT_STALE) return EVT_SENSOR_STALE;
    if (slot == SLOT_SAT) return EVT_CAP_SAT;
    return EVT_THERM_LIMIT;
  endfunction

  logic                                 trace_on;
  int                                   m_frac;
  longint                               m_power_prev;
  int                                   m_cap_word       [         N_PLL];
  logic                                 m_floor;
  logic                                 m_sat;
  logic     [     N_PLL-1:0]            m_watch;
  logic                                 m_hold;
  int                                   m_ceiling        [         N_PLL];
  int                                   m_tps            [        N_RAIL];
  int                                   m_lost_held      [        N_RAIL];
  logic                                 m_trip;
  int                                   m_icnt;
  logic     [    N_RAIL-1:0]            m_hot_prev;
  logic     [     N_PLL-1:0]            m_relock_prev;
  logic     [    N_RAIL-1:0][VID_W-1:0] m_vid_prev;
  logic     [  N_SENSOR-1:0]            m_stale_prev;
  logic     [ N_CLUSTER-1:0]            m_thr;
  int                                   m_sum_hist       [N_CLUSTER*HIST];
  logic     [    N_SLOT-1:0]            m_pend;
  logic                                 m_evt_valid;
  logic     [EVT_CODE_W-1:0]            m_evt_code;
  int                                   m_evt_arg;
  int                                   m_limit_rail;
  logic     [    N_RAIL-1:0]            m_lost_prev;
  logic                                 m_irq_trip;
  logic                                 m_irq_hot;
  logic                                 m_irq_sat;
  logic                                 m_irq_stale;

  // Step in progress
  logic                                 m_step_on;
  logic                                 m_step_abort;
  logic                                 m_req_waiting;
  dp_op_t                               m_op_waiting;
  pi_step_t                             m_pi;
  logic     [     N_PLL-1:0]            m_mask;
  int                                   m_n_ops;
  int                                   m_ops_granted;
  int                                   m_ops_done;
  int                                   m_frac_at;
  int                                   m_capped         [         N_PLL];
  int                                   m_n_capped;
  logic                                 m_floor_new;
  longint                               m_op_a           [       MAX_OPS];
  longint                               m_op_b           [       MAX_OPS];
  int                                   m_op_shift       [       MAX_OPS];
  int                                   m_top            [       MAX_OPS];
  int                                   m_low            [       MAX_OPS];

  // Coverage of the model
  int                                   cov_steps;
  int                                   cov_held;
  int                                   cov_inband;
  int                                   cov_floor_stop;
  int                                   cov_clamp;
  int                                   cov_kept_word;
  int                                   cov_sat;
  int                                   cov_therm_change;
  int                                   cov_throttle_set;
  int                                   cov_evt;
  int                                   cov_abort;
  int                                   cov_lost;

  task automatic model_reset();
    mc = 0;
    m_frac = FRAC_MAX;
    m_power_prev = -1;
    m_floor = 1'b0;
    m_sat = 1'b0;
    m_watch = '0;
    m_hold = 1'b0;
    m_trip = 1'b0;
    m_icnt = 0;
    m_hot_prev = '0;
    m_relock_prev = '0;
    m_vid_prev = '0;
    m_stale_prev = '0;
    m_thr = '0;
    m_pend = '0;
    m_evt_valid = 1'b0;
    m_evt_code = '0;
    m_evt_arg = 0;
    m_limit_rail = 0;
    m_lost_prev = '0;
    m_irq_trip = 1'b0;
    m_irq_hot = 1'b0;
    m_irq_sat = 1'b0;
    m_irq_stale = 1'b0;
    m_step_on = 1'b0;
    m_step_abort = 1'b0;
    m_req_waiting = 1'b0;
    for (int p = 0; p < N_PLL; p++) begin
      m_cap_word[p] = int'(NO_CEILING);
      m_ceiling[p]  = int'(NO_CEILING);
    end
    for (int r = 0; r < N_RAIL; r++) begin
      m_tps[r] = PSTATE_TOP;
      m_lost_held[r] = PSTATE_TOP;
    end
    for (int i = 0; i < N_CLUSTER * HIST; i++) m_sum_hist[i] = 0;
  endtask

  function automatic int therm_word(input int p);
    int tps;
    tps = m_tps[mdl_pll_rail(p)];
    return (tps == PSTATE_TOP) ? int'(NO_CEILING) : int'(pstate[p][tps].freq);
  endfunction

  task automatic model_compare();
    for (int p = 0; p < N_PLL; p++)
      if (ceiling[p] !== FREQ_W'(m_ceiling[p]))
        fail_check($sformatf(
                   "ceiling of PLL %0d: expected %0h, seen %0h", p, m_ceiling[p], ceiling[p]));
    for (int r = 0; r < N_RAIL; r++)
      if (therm_pstate[r] !== PSTATE_W'(m_tps[r]))
        fail_check(
            $sformatf(
            "thermal P-state of rail %0d: expected %0d, seen %0d", r, m_tps[r], therm_pstate[r]));
    if (cap_frac !== FRAC_W'(m_frac))
      fail_check($sformatf("fraction: expected %0h, seen %0h", m_frac, cap_frac));
    if (cap_sat !== m_sat) fail_check($sformatf("sat: expected %0b, seen %0b", m_sat, cap_sat));
    if (cap_hold !== m_hold)
      fail_check($sformatf(
                 "hold: expected %0b, seen %0b (watch %b, step %0b, enable %0b)",
                 m_hold,
                 cap_hold,
                 m_watch,
                 m_step_on,
                 cap_en
                 ));
    if (thermal_trip !== m_trip)
      fail_check($sformatf("trip: expected %0b, seen %0b", m_trip, thermal_trip));
    if (cluster_throttle !== m_thr)
      fail_check($sformatf("throttle: expected %b, seen %b", m_thr, cluster_throttle));
    if (evt_valid !== m_evt_valid || (m_evt_valid && (evt_code !== m_evt_code ||
                                                      evt_arg !== EVT_ARG_W'(m_evt_arg))))
      fail_check($sformatf(
                 "event: expected valid=%0b code=%0d arg=%0d, seen valid=%0b code=%0d arg=%0d",
                 m_evt_valid,
                 m_evt_code,
                 m_evt_arg,
                 evt_valid,
                 evt_code,
                 evt_arg
                 ));
    if (therm_lost !== m_lost_prev)
      fail_check($sformatf("lost rails: expected %b, seen %b", m_lost_prev, therm_lost));
    if ({irq_trip, irq_hot, irq_cap_sat, irq_stale} !== {m_irq_trip, m_irq_hot, m_irq_sat,
                                                          m_irq_stale})
      fail_check($sformatf(
                 "interrupts trip/hot/sat/stale: expected %b, seen %b",
                 {
                   m_irq_trip, m_irq_hot, m_irq_sat, m_irq_stale
                 },
                 {
                   irq_trip, irq_hot, irq_cap_sat, irq_stale
                 }
                 ));
    pass_check();

    // Operations of the step, checked at their grant
    if (cap_req === 1'bx) fail_check("unknown datapath request");
    if (m_step_abort && cap_req && !m_req_waiting)
      fail_check("datapath request raised after the loop was disabled");
    if (m_req_waiting && (!cap_req || cap_op != m_op_waiting))
      fail_check("capping request dropped or changed before its grant");
    // The table words of a SCALE operation are taken in the first cycle of
    // its request
    if (cap_req && !m_req_waiting && m_step_on && m_ops_granted >= OP_SCALE
        && m_ops_granted < m_n_ops) begin
      m_top[m_ops_granted]  = int'(pstate[m_capped[m_ops_granted-OP_SCALE]][PSTATE_TOP].freq);
      m_low[m_ops_granted]  = int'(pstate[m_capped[m_ops_granted-OP_SCALE]][0].freq);
      m_op_b[m_ops_granted] = longint'(m_top[m_ops_granted]);
    end
    m_req_waiting = cap_req && !dp_gnt[DP_CAP];
    m_op_waiting  = cap_op;
    if (cap_req && !m_step_on) fail_check("datapath request outside a step");
    if (dp_gnt[DP_CAP]) begin
      if (!m_step_on || m_ops_granted >= m_n_ops) begin
        fail_check("datapath grant beyond the operations of the step");
      end else begin
        if (cap_op.a !== DP_A_W'(m_op_a[m_ops_granted]) || cap_op.b !== DP_B_W'(
            m_op_b[m_ops_granted]) || cap_op.shift !== DP_SHIFT_W'(m_op_shift[m_ops_granted])
            || cap_op.c !== '0)
          fail_check($sformatf(
                     "operation %0d of the step: expected a=%0d b=%0d shift=%0d c=0, seen a=%0d b=%0d shift=%0d c=%0d",
                     m_ops_granted,
                     m_op_a[m_ops_granted],
                     m_op_b[m_ops_granted],
                     m_op_shift[m_ops_granted],
                     cap_op.a,
                     cap_op.b,
                     cap_op.shift,
                     cap_op.c
                     ));
        else pass_check();
        m_ops_granted = m_ops_granted + 1;
      end
    end
  endtask

  // Operations of a computed step started in this cycle
  // Step length, from the strobe to the cycle of the last SCALE result
  int m_step_cycle;
  int m_step_worst;
  int m_steps_timed;

  task automatic model_step_start();
    int n;
    m_step_cycle = mc;
    m_pi = mdl_pi_step(
        longint'(pkg_power),
        int'(power_limit),
        int'(pi_kp),
        int'(pi_ki),
        int'(pi_band),
        m_frac,
        m_power_prev,
        m_floor
    );
    m_mask = cap_pll_mask;
    m_op_a[OP_BAND] = longint'(power_limit);
    m_op_b[OP_BAND] = longint'(pi_band);
    m_op_shift[OP_BAND] = 14;
    m_op_a[OP_INT] = mdl_abs(m_pi.e);
    m_op_b[OP_INT] = longint'(pi_ki);
    m_op_shift[OP_INT] = 4;
    m_op_a[OP_PROP] = mdl_abs(m_pi.d);
    m_op_b[OP_PROP] = longint'(pi_kp);
    m_op_shift[OP_PROP] = 4;
    n = 0;
    for (int p = 0; p < N_PLL; p++) begin
      if (m_mask[p]) begin
        m_capped[n] = p;
        m_op_a[OP_SCALE+n] = longint'(m_pi.frac_new + 1);
        m_op_b[OP_SCALE+n] = longint'(pstate[p][PSTATE_TOP].freq);
        m_op_shift[OP_SCALE+n] = 16;
        n = n + 1;
      end
    end
    m_n_capped = n;
    m_n_ops = OP_SCALE + n;
    m_ops_granted = 0;
    m_ops_done = 0;
    m_frac_at = -1;
    m_floor_new = (n > 0);
    m_step_on = 1'b1;
    m_step_abort = 1'b0;
    cov_steps = cov_steps + 1;
    if (m_pi.inband) cov_inband = cov_inband + 1;
    if (m_pi.delta < 0 && m_floor) cov_floor_stop = cov_floor_stop + 1;
    if (longint'(m_frac) + m_pi.delta < 0 || longint'(m_frac) + m_pi.delta > FRAC_MAX)
      cov_clamp = cov_clamp + 1;
  endtask

  task automatic model_step_end(inout logic sat_rise);
    logic sat_new;
    m_floor = m_floor_new;
    sat_new = m_floor_new && (m_pi.e < 0);
    if (sat_new && !m_sat) begin
      sat_rise = 1'b1;
      cov_sat  = cov_sat + 1;
    end
    m_sat = sat_new;
    m_step_on = 1'b0;
  endtask

  task automatic model_cycle();
    logic              sat_rise;
    logic              trip_set;
    logic              hot_rise;
    logic              limit_change;
    logic              stale_rise;
    logic [N_RAIL-1:0] lost_rise;
    logic              stepped;
    int                stepped_first;
    logic              step_cycle;
    logic              interval_end;
    logic [ N_PLL-1:0] watch_new;
    logic              hold_new;
    logic [N_RAIL-1:0] hot_now;
    int                tps_new      [N_RAIL];
    int                ceiling_new  [ N_PLL];
    int                k;
    int                p;
    int                word;
    int                s8;
    int                lim;
    int                hyst;
    logic              slot_taken;
    logic              busy;

    sat_rise = 1'b0;
    step_cycle = 1'b0;
    busy = m_step_on;
    watch_new = m_watch;
    hold_new = m_hold;

    // Effective ceilings from the registers of this cycle
    for (int q = 0; q < N_PLL; q++) begin
      word = therm_word(q);
      ceiling_new[q] = (m_cap_word[q] < word) ? m_cap_word[q] : word;
    end

    // Results of the step
    if (dp_res_valid[DP_CAP]) begin
      if (!m_step_on) fail_check("capping result outside a step");
      k = m_ops_done;
      m_ops_done = m_ops_done + 1;
      if (m_step_on && !m_step_abort) begin
        if (k == OP_PROP) m_frac_at = mc + 2;
        if (k >= OP_SCALE && k < m_n_ops) begin
          p = m_capped[k-OP_SCALE];
          word = mdl_cap_word(
              mdl_scale(
                  m_pi.frac_new, m_top[k]
              ),
              m_top[k],
              m_low[k],
              m_cap_word[p],
              int'(cap_min_step)
          );
          if (mdl_scale(m_pi.frac_new, m_top[k]) > m_low[k]) m_floor_new = 1'b0;
          if (word != m_cap_word[p]) watch_new[p] = 1'b1;
          else cov_kept_word = cov_kept_word + 1;
          m_cap_word[p] = word;
          if (k == m_n_ops - 1) begin
            model_step_end(sat_rise);
            if (m_n_capped == N_PLL && mc - m_step_cycle > m_step_worst)
              m_step_worst = mc - m_step_cycle;
            if (m_n_capped == N_PLL) m_steps_timed = m_steps_timed + 1;
          end
        end
      end
    end
    if (m_step_on && !m_step_abort && mc == m_frac_at) begin
      m_frac = m_pi.frac_new;
      m_power_prev  = m_pi.pc;
      for (int q = 0; q < N_PLL; q++) begin
        if (!m_mask[q]) begin
          if (m_cap_word[q] != int'(NO_CEILING)) watch_new[q] = 1'b1;
          m_cap_word[q] = int'(NO_CEILING);
        end
      end
      if (m_n_capped == 0) model_step_end(sat_rise);
    end
    if (m_step_on && m_step_abort && m_ops_done == m_ops_granted && !cap_req) m_step_on = 1'b0;

    // A new step; the last cycle of a step still ignores a strobe
    if (cap_en && pkg_power_valid && !busy) begin
      step_cycle = 1'b1;
      if (m_hold) cov_held = cov_held + 1;
      else model_step_start();
    end

    // Hold rule
    if (step_cycle) begin
      watch_new = '0;
      hold_new  = 1'b0;
    end else begin
      for (int q = 0; q < N_PLL; q++) begin
        if (m_watch[q] && ((pll_relock[q] && !m_relock_prev[q]) || rail_vid[mdl_pll_rail(
                q
            )] != m_vid_prev[mdl_pll_rail(
                q
            )]))
          hold_new = 1'b1;
      end
    end
    if (trace_on && (watch_new != m_watch || hold_new != m_hold || step_cycle))
      $display(
          "TRACE %0d step=%0b held=%0b watch %b->%b hold %0b->%0b relock %b/%b en %0b",
          mc,
          step_cycle,
          m_hold,
          m_watch,
          watch_new,
          m_hold,
          hold_new,
          pll_relock,
          m_relock_prev,
          cap_en
      );
    m_watch = watch_new;
    m_hold  = hold_new;

    // Disabled loop
    if (!cap_en) begin
      if (m_step_on && !m_step_abort) begin
        m_step_abort = 1'b1;
        cov_abort = cov_abort + 1;
      end
      if (m_step_on && m_ops_done == m_ops_granted && !cap_req) m_step_on = 1'b0;
      m_frac  = FRAC_MAX;
      m_power_prev   = -1;
      m_floor = 1'b0;
      m_sat   = 1'b0;
      m_watch = '0;
      m_hold  = 1'b0;
      for (int q = 0; q < N_PLL; q++) m_cap_word[q] = int'(NO_CEILING);
    end

    // Thermal interval, steps and trip
    interval_end = 1'b0;
    if (tick) begin
      if (m_icnt >= ((therm_interval == 0) ? 1 : int'(therm_interval)) - 1) begin
        interval_end = 1'b1;
        m_icnt = 0;
      end else m_icnt = m_icnt + 1;
    end
    // A trip of this cycle takes rule 1, so it raises no limit change
    trip_set = 1'b0;
    for (int r = 0; r < N_RAIL; r++)
      if (rail_temp_valid[r] && rail_temp[r] >= therm_crit) trip_set = 1'b1;
    // Rules in order: trip, lost rail at the fail-safe, interval step. A
    // loss takes the rail's P-state of its first cycle as its held value.
    limit_change = 1'b0;
    stepped_first = -1;
    for (int r = 0; r < N_RAIL; r++) begin
      tps_new[r] = m_tps[r];
      stepped = 1'b0;
      if (rail_lost[r] && !m_lost_prev[r]) m_lost_held[r] = m_tps[r];
      if (m_trip || trip_set) begin
        tps_new[r] = 0;
      end else if (rail_lost[r]) begin
        tps_new[r] = mdl_therm_lost(m_lost_held[r], 1'b0, int'(therm_failsafe));
      end else if (interval_end) begin
        tps_new[r] = mdl_therm_step(
            m_tps[r],
            1'b0,
            rail_temp_valid[r],
            int'(rail_temp[r]),
            int'(therm_hot),
            int'(therm_hyst)
        );
        stepped = tps_new[r] != m_tps[r];
      end
      if (stepped) begin
        limit_change = 1'b1;
        if (stepped_first < 0) stepped_first = r;
      end
      hot_now[r] = rail_temp_valid[r] && rail_temp[r] >= therm_hot;
    end
    if (limit_change) cov_therm_change = cov_therm_change + 1;
    if (trip_set) for (int r = 0; r < N_RAIL; r++) tps_new[r] = 0;
    trip_set = trip_set && !m_trip;
    if (trip_set) m_trip = 1'b1;
    for (int r = 0; r < N_RAIL; r++) m_tps[r] = tps_new[r];
    hot_rise   = |(hot_now & ~m_hot_prev);
    stale_rise = |(sensor_stale & ~m_stale_prev);
    lost_rise  = rail_lost & ~m_lost_prev;
    if (lost_rise != 0) cov_lost = cov_lost + 1;

    // Throttle: the compare of this cycle sees the activity of cycles mc-9 .. mc-2
    for (int c = 0; c < N_CLUSTER; c++) begin
      m_sum_hist[c*HIST+(mc%HIST)] = mdl_cluster_sum(core_activity, cur_weight, c);
      s8 = 0;
      for (int i = 2; i <= 9; i++) if (mc - i >= 0) s8 = s8 + m_sum_hist[c*HIST+((mc-i)%HIST)];
      lim  = int'(cur_limit[c]);
      hyst = int'(cur_hyst);
      if (s8 > THROTTLE_SPAN * lim) begin
        if (!m_thr[c]) cov_throttle_set = cov_throttle_set + 1;
        m_thr[c] = 1'b1;
      end else if (s8 < THROTTLE_SPAN * (lim - hyst)) m_thr[c] = 1'b0;
    end

    // Event queue: offer first, then the causes of this cycle
    if (!m_evt_valid || evt_ack) begin
      m_evt_valid = 1'b0;
      slot_taken  = 1'b0;
      for (int e = 0; e < N_SLOT; e++) begin
        if (m_pend[e] && !slot_taken) begin
          slot_taken = 1'b1;
          m_evt_valid = 1'b1;
          m_evt_code = slot_code(e);
          if (e >= SLOT_LOST && e < SLOT_STALE) m_evt_arg = e - SLOT_LOST;
          else if (e == SLOT_LIMIT) m_evt_arg = m_limit_rail;
          else m_evt_arg = 0;
          m_pend[e] = 1'b0;
          cov_evt = cov_evt + 1;
        end
      end
    end
    if (trip_set) m_pend[SLOT_TRIP] = 1'b1;
    for (int r = 0; r < N_RAIL; r++) if (lost_rise[r]) m_pend[SLOT_LOST+r] = 1'b1;
    if (stale_rise) m_pend[SLOT_STALE] = 1'b1;
    if (sat_rise) m_pend[SLOT_SAT] = 1'b1;
    if (limit_change) begin
      m_pend[SLOT_LIMIT] = 1'b1;
      m_limit_rail = stepped_first;
    end
    m_irq_trip  = trip_set;
    m_irq_hot   = hot_rise;
    m_irq_sat   = sat_rise;
    m_irq_stale = stale_rise;

    for (int q = 0; q < N_PLL; q++) m_ceiling[q] = ceiling_new[q];
    m_hot_prev = hot_now;
    m_relock_prev = pll_relock;
    m_vid_prev = rail_vid;
    m_stale_prev = sensor_stale;
    m_lost_prev = rail_lost;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_compare();
      model_cycle();
      mc = mc + 1;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int                        strobe_period;
  int                        strobe_phase;
  int                        power_mode;
  int                        ack_rate;
  int                        relock_rate;
  int                        vid_rate;
  int                        temp_rate;
  int                        stale_rate;
  int                        lost_rate;
  int                        act_level      [N_CLUSTER];
  logic [N_CORE*N_CLASS-1:0] activity_flat;

  // A fixed weighted sum on one cluster
  logic                      forced;
  int                        forced_cluster;
  int                        forced_sum;

  function automatic logic [POWER_W-1:0] next_power();
    int l;
    l = int'(power_limit);
    case (power_mode)
      0: return POWER_W'($urandom_range(l + l / 16, (l > l / 16) ? l - l / 16 : 0));
      1: return POWER_W'($urandom_range(l + l / 2 + 10, l + 1));
      2: return POWER_W'($urandom_range((l > 0) ? l - 1 : 0, 0));
      3: return (chance(500) != 0) ? '1 : POWER_W'($urandom_range(300000, 131000));
      5: return POWER_W'(l / 2);
      default: return POWER_W'($urandom >> $urandom_range(31, 14));
    endcase
  endfunction

  // A directed strobe is taken at the next falling edge
  logic               strobe_req;
  logic [POWER_W-1:0] strobe_power;

  task automatic strobe(input logic [POWER_W-1:0] power);
    strobe_power = power;
    strobe_req   = 1'b1;
    while (strobe_req) @(negedge clk);
  endtask

  always @(negedge clk) begin
    pkg_power_valid = 1'b0;
    if (strobe_req) begin
      strobe_req = 1'b0;
      pkg_power_valid = 1'b1;
      pkg_power = strobe_power;
    end else if (rst_n && strobe_period > 0) begin
      strobe_phase = strobe_phase + 1;
      if (strobe_phase >= strobe_period) begin
        strobe_phase = 0;
        pkg_power_valid = 1'b1;
        pkg_power = next_power();
      end else if (chance(100) != 0) begin
        pkg_power = POWER_W'($urandom);
      end
    end
    evt_ack = evt_valid && (chance(ack_rate) != 0);
    if (relock_rate > 0)
      for (int p = 0; p < N_PLL; p++) if (chance(relock_rate) != 0) pll_relock[p] = !pll_relock[p];
    if (vid_rate > 0 || temp_rate > 0)
      for (int r = 0; r < N_RAIL; r++) begin
        if (chance(vid_rate) != 0) rail_vid[r] = VID_W'($urandom);
        if (chance(temp_rate) != 0) begin
          rail_temp[r] = TEMP_W
              '($urandom_range(int'(therm_hot) + 30, (therm_hot > 40) ? int'(therm_hot) - 40 : 0));
          rail_temp_valid[r] = chance(900) != 0;
        end
      end
    if (stale_rate > 0)
      for (int s = 0; s < N_SENSOR; s++)
      if (chance(stale_rate) != 0) sensor_stale[s] = !sensor_stale[s];
    // A lost rail has no valid temperature in the block, but the rules also
    // hold for any other mix, which the odd case here exercises
    if (lost_rate > 0)
      for (int r = 0; r < N_RAIL; r++)
      if (chance(lost_rate) != 0) begin
        rail_lost[r] = !rail_lost[r];
        if (chance(900) != 0) rail_temp_valid[r] = !rail_lost[r];
        if (chance(100) != 0) therm_failsafe = PSTATE_W'($urandom);
      end
    activity_flat = '0;
    for (int k = 0; k < N_CORE; k++)
    if (act_level[k/CORES_PER_CLUSTER] > 0)
      for (int j = 0; j < N_CLASS; j++)
      activity_flat[k*N_CLASS+j] = rst_n && (chance(act_level[k/CORES_PER_CLUSTER]) != 0);
    if (forced) drive_forced();
    core_activity = activity_flat;
  end

  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic random_tables();
    int word;
    logic [N_PLL*N_PSTATE*$bits(pstate_t)-1:0] flat;
    flat = '0;
    for (int p = 0; p < N_PLL; p++) begin
      word = $urandom_range(200, 1);
      for (int e = 0; e < N_PSTATE; e++) begin
        flat = flat | ($bits(flat)'({FREQ_W'(word), VID_W'(8'h30 + 8 * e)}) <<
                       ((p * N_PSTATE + e) * $bits(pstate_t)));
        word = word + $urandom_range(500, 1);
        if (word > 4095) word = 4095;
      end
    end
    pstate = flat;
  endtask

  task automatic random_loop_settings();
    power_limit = (chance(100) != 0) ? 16'hFFFF : 16'($urandom_range(60000, 50));
    pi_kp = (chance(100) != 0) ? '1 : 12'($urandom >> $urandom_range(31, 20));
    pi_ki = (chance(100) != 0) ? '1 : 12'($urandom >> $urandom_range(31, 20));
    pi_band = 8'($urandom);
    cap_min_step = (chance(200) != 0) ? '0 : 12'($urandom_range(300, 0));
    cap_pll_mask = (chance(100) != 0) ? '0 : ((chance(200) != 0) ? '1 : N_PLL'($urandom));
  endtask

  // Settings change only while no step runs
  task automatic wait_idle_step();
    while (m_step_on || pkg_power_valid) @(negedge clk);
  endtask

  task automatic do_reset();
    strobe_period = 0;
    rail_temp_valid = '0;
    sensor_stale = '0;
    rail_lost = '0;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
  endtask

  task automatic quiet();
    strobe_period = 0;
    ack_rate = 500;
    relock_rate = 0;
    vid_rate = 0;
    temp_rate = 0;
    stale_rate = 0;
    lost_rate = 0;
    be_load = 0;
    other_client = 0;
    for (int c = 0; c < N_CLUSTER; c++) act_level[c] = 0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // PI steps over random power, limit, gains, band, mask and minimum step
  task automatic test_pi_random(input int steps);
    test_name = "pi_random";
    quiet();
    cap_en = 1'b1;
    strobe_period = 120;
    relock_rate = 5;
    vid_rate = 2;
    for (int i = 0; i < steps; i++) begin
      if (i % 8 == 0) begin
        wait_idle_step();
        random_loop_settings();
        power_mode = $urandom_range(4, 0);
        be_load = (chance(300) != 0) ? $urandom_range(300, 0) : 0;
        other_client = $urandom_range(500, 0);
      end
      step(strobe_period);
    end
  endtask

  // Loop on the four cluster PLLs with power far above a limit of 2000
  task automatic overload(input logic [7:0] band);
    cap_en = 1'b1;
    power_limit = 16'd2000;
    pi_kp = 12'h040;
    pi_ki = 12'h100;
    pi_band = band;
    cap_min_step = 12'd16;
    cap_pll_mask = 7'h0F;
    power_mode = 3;
  endtask

  // Power held far above the limit drives every capped PLL to its lowest word
  task automatic test_windup();
    test_name = "windup";
    quiet();
    wait_idle_step();
    overload(8'h04);
    strobe_period = 100;
    step(100 * 15);
    check_eq("sat after a long overload", 1, cap_sat);
    for (int p = 0; p < N_CLUSTER; p++)
      check_eq($sformatf("ceiling of capped PLL %0d at its lowest word", p), pstate[p][0].freq,
               ceiling[p]);
    // A steady power below the limit leaves only the integral term, so the
    // fraction climbs in every step whatever the random stream
    power_mode = 5;
    step(100 * 15);
    check_eq("sat after the overload ends", 0, cap_sat);
    check_eq("fraction back at the top", FRAC_MAX, cap_frac);
    power_mode = 0;
    step(100 * 10);
  endtask

  // The first computed step after a reset, with the loop enabled through the
  // reset and power far above the limit, lowers the fraction
  task automatic test_reset_enabled();
    test_name = "reset_enabled";
    quiet();
    wait_idle_step();
    overload(8'h00);
    do_reset();
    strobe_period = 100;
    step(100 * 4);
    if (cap_frac != FRAC_W'(FRAC_MAX)) pass_check();
    else fail_check("fraction not lowered by the first steps after a reset");
    power_mode = 0;
    step(100 * 4);
  endtask

  // Own change with a relock holds one step; a relock of another PLL does not
  task automatic test_hold();
    int frac_before;
    int held_before;
    test_name = "hold";
    quiet();
    wait_idle_step();
    cap_en = 1'b0;
    step(2);
    cap_en = 1'b1;
    power_limit = 16'd4000;
    pi_kp = 12'h040;
    pi_ki = 12'h080;
    pi_band = 8'h00;
    cap_min_step = 12'd1;
    cap_pll_mask = 7'h03;
    pkg_power = 32'd6000;
    for (int i = 0; i < 6; i++) begin
      // Step from a fresh loop with the power above the limit: the capped words change
      strobe_period = 0;
      cap_en = 1'b0;
      step(2);
      cap_en = 1'b1;
      step(2);
      strobe(32'd6000 + 32'($urandom_range(500, 0)));
      step(120);
      check_eq("hold after a computed step", 0, cap_hold);
      if (i % 2 == 0) begin
        pll_relock[0] = !pll_relock[0];
        if (!pll_relock[0]) begin
          step(1);
          pll_relock[0] = 1'b1;
        end
        step(2);
        check_eq("hold after a relock of a PLL the step changed", 1, cap_hold);
      end else begin
        pll_relock[5] = !pll_relock[5];
        rail_vid[RAIL_GFX] = rail_vid[RAIL_GFX] + 1;
        step(2);
        check_eq("hold after a relock of a PLL the step left alone", 0, cap_hold);
      end
      frac_before = int'(cap_frac);
      held_before = cov_held;
      strobe(pkg_power);
      step(120);
      if (i % 2 == 0) check_eq("fraction kept by a held step", frac_before, cap_frac);
      check_eq("held steps", (i % 2 == 0) ? 1 : 0, cov_held - held_before);
      check_eq("hold after any step", 0, cap_hold);
    end
  endtask

  // Thermal limits of the thermal cases, every rail cool
  task automatic therm_setup(input logic [DUR_W-1:0] interval);
    therm_hot = 10'd360;
    therm_hyst = 10'd20;
    therm_crit = 10'd420;
    therm_interval = interval;
    tick_period = 5;
    rail_temp_valid = '1;
    for (int r = 0; r < N_RAIL; r++) rail_temp[r] = 10'd300;
  endtask

  // Rails step down while hot, up below hot minus hysteresis, then a trip
  task automatic test_thermal();
    test_name = "thermal";
    quiet();
    therm_setup(16'd4);
    step(200);
    rail_temp[2] = 10'd360;
    rail_temp[4] = 10'd400;
    step(5 * 4 * 9);
    check_eq("rail 2 at P-state 0 after 8 hot intervals", 0, therm_pstate[2]);
    check_eq("GPU ceiling at entry 0", pstate[PLL_GPU][0].freq, ceiling[PLL_GPU]);
    rail_temp[2] = 10'd345;
    step(5 * 4 * 3);
    check_eq("rail 2 held inside the hysteresis", 0, therm_pstate[2]);
    rail_temp[2] = 10'd339;
    rail_temp_valid[4] = 1'b0;
    step(5 * 4 * 9);
    check_eq("rail 2 back at P-state 7", 7, therm_pstate[2]);
    check_eq("rail 4 held without a valid temperature", 0, therm_pstate[4]);
    temp_rate = 30;
    step(SHORT ? 1000 : 3000);
    temp_rate = 0;
    for (int r = 0; r < N_RAIL; r++) rail_temp[r] = 10'd300;
    // The random phase may leave a rail without a valid temperature
    rail_temp_valid = '1;
    step(50);
    rail_temp[3] = therm_crit;
    step(3);
    rail_temp[3] = 10'd300;
    check_eq("trip set", 1, thermal_trip);
    for (int p = 0; p < N_PLL; p++)
      check_eq($sformatf("ceiling of PLL %0d after a trip", p), pstate[p][0].freq, ceiling[p]);
    step(5 * 4 * 12);
    check_eq("trip sticky", 1, thermal_trip);
    for (int p = 0; p < N_PLL; p++)
      check_eq($sformatf("ceiling of PLL %0d long after a trip", p), pstate[p][0].freq, ceiling[p]);
    do_reset();
    check_eq("trip cleared by reset", 0, thermal_trip);
  endtask

  // Throttle latency from a sustained step just above the limit
  task automatic test_throttle();
    int start;
    int seen;
    test_name = "throttle";
    quiet();
    cur_weight = {6'd8, 6'd4, 6'd2, 6'd1};
    cur_hyst   = 12'd4;
    for (int c = 0; c < N_CLUSTER; c++) cur_limit[c] = 12'd20;
    for (int i = 0; i < 6; i++) begin
      // Step to 21 units a cycle on cluster 1: classes 3 and 1 of core 4, 2 and 0 of core 5,
      // 0 of cores 6 and 7... kept fixed by direct drive
      step(30);
      force_activity(1, 21);
      start = mc;
      seen  = -1;
      for (int t = 0; t < 30; t++) begin
        step(1);
        if (cluster_throttle[1] && seen < 0) seen = mc - start;
      end
      $display("MEASURE throttle_latency_cycles %0d", seen);
      check_eq("throttle within its bound of a sustained step", 1,
               seen >= 0 && seen <= THROTTLE_BOUND);
      force_activity(1, 15);
      start = mc;
      seen  = -1;
      for (int t = 0; t < 30; t++) begin
        step(1);
        if (!cluster_throttle[1] && seen < 0) seen = mc - start;
      end
      check_eq("throttle released within its bound", 1, seen >= 0 && seen <= THROTTLE_BOUND);
      release_activity();
    end
    // Random levels on every cluster
    for (int i = 0; i < (SHORT ? 15 : 40); i++) begin
      for (int c = 0; c < N_CLUSTER; c++) begin
        act_level[c] = $urandom_range(400, 0);
        cur_limit[c] = 12'($urandom_range(120, 0));
      end
      cur_hyst = 12'($urandom_range(40, 0));
      step($urandom_range(100, 10));
    end
    quiet();
    step(20);
  endtask


  task automatic force_activity(input int c, input int sum);
    forced = 1'b1;
    forced_cluster = c;
    forced_sum = sum;
  endtask

  task automatic release_activity();
    forced = 1'b0;
  endtask

  task automatic drive_forced();
    int left;
    left = forced_sum;
    for (int k = 0; k < CORES_PER_CLUSTER; k++) begin
      for (int j = N_CLASS - 1; j >= 0; j--) begin
        activity_flat[(forced_cluster*CORES_PER_CLUSTER+k)*N_CLASS+j] =
            (left >= int'(cur_weight[j]));
        if (left >= int'(cur_weight[j])) left = left - int'(cur_weight[j]);
      end
    end
  endtask

  // Loop settings of the disable cases, applied between steps
  task automatic disable_setup();
    wait_idle_step();
    cap_en = 1'b1;
    cap_pll_mask = '1;
    power_limit = 16'd3000;
    pi_kp = 12'h040;
    pi_ki = 12'h020;
    pi_band = 8'h04;
    cap_min_step = 12'd4;
  endtask

  // Disable in the middle of steps, with and without break-even load
  task automatic test_disable();
    test_name = "disable";
    quiet();
    disable_setup();
    for (int i = 0; i < 16; i++) begin
      be_load = (i % 2 == 1) ? 600 : 0;
      strobe(32'd3000 + 32'($urandom_range(3000, 0)));
      step($urandom_range(60, 1));
      cap_en = 1'b0;
      step($urandom_range(3, 1));
      be_load = 0;
      while (m_step_on) step(1);
      step(5);
      cap_en = 1'b1;
      step(10);
      strobe(32'd2000);
      step(80);
    end
    quiet();
  endtask

  // Everything at once, with stale sensors, event backpressure and resets
  task automatic test_mixed(input int cycles);
    test_name = "mixed";
    quiet();
    cap_en = 1'b1;
    therm_interval = 16'd3;
    tick_period = 7;
    strobe_period = 150;
    power_mode = 0;
    relock_rate = 10;
    vid_rate = 3;
    temp_rate = 20;
    stale_rate = 3;
    lost_rate = 2;
    ack_rate = 200;
    be_load = 300;
    other_client = 300;
    for (int c = 0; c < N_CLUSTER; c++) act_level[c] = $urandom_range(300, 0);
    for (int i = 0; i < cycles / 500; i++) begin
      // Table words and the minimum step may also change during a step, but
      // not under a waiting request, whose operation must hold until its grant
      step($urandom_range(499, 1));
      if (chance(300) != 0 && (LIVE_TABLES || !cap_req)) random_tables();
      if (chance(300) != 0) cap_min_step = 12'($urandom_range(300, 0));
      step(1);
      if (i % 5 == 4) begin
        wait_idle_step();
        random_loop_settings();
        power_mode = $urandom_range(4, 0);
        cap_en = chance(900) != 0;
      end
    end
    // Reset in mid-traffic, then a strobe in the first cycle after it
    step($urandom_range(100, 1));
    do_reset();
    strobe(32'd100);
    strobe_period = 150;
    step(2000);
  endtask

  // Disable at every cycle of one step, so that each loop state sees it
  task automatic test_disable_sweep();
    test_name = "disable_sweep";
    quiet();
    disable_setup();
    for (int offset = 1; offset <= 48; offset++) begin
      strobe(32'd3500 + 32'(offset * 40));
      step(offset);
      cap_en = 1'b0;
      step(1);
      while (m_step_on) step(1);
      step(3);
      cap_en = 1'b1;
      step(4);
    end
    quiet();
  endtask

  // An interval of 0 ends at every tick, as an interval of 1 does
  task automatic test_therm_interval_zero();
    test_name = "therm_interval_zero";
    quiet();
    do_reset();
    therm_setup(16'd0);
    step(50);
    check_eq("rail 1 at P-state 7 while cool", 7, therm_pstate[1]);
    rail_temp[1] = 10'd380;
    step(5 * 12);
    check_eq("rail 1 at P-state 0 after 12 hot ticks", 0, therm_pstate[1]);
    rail_temp[1] = 10'd300;
    step(5 * 12);
    check_eq("rail 1 back at P-state 7 after 12 cool ticks", 7, therm_pstate[1]);
    therm_interval = 16'd8;
  endtask

  // ===========================================================================
  // Monitor of the lost-rail case
  // ===========================================================================
  // Counts interval ends from the ticks since reset and records every event
  // the log takes, for expected values worked out by hand from the rules.
  localparam int MAX_TAKEN = 256;

  int                  mon_ticks;
  int                  mon_iends;
  int                  n_taken;
  logic [EVT_CODE_W-1:0] taken_code [MAX_TAKEN];
  int                  taken_arg  [MAX_TAKEN];

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_ticks = 0;
      mon_iends = 0;
      n_taken   = 0;
    end else begin
      if (tick) begin
        mon_ticks = mon_ticks + 1;
        if (mon_ticks % ((therm_interval == 0) ? 1 : int'(therm_interval)) == 0)
          mon_iends = mon_iends + 1;
      end
      if (evt_valid && evt_ack && n_taken < MAX_TAKEN) begin
        taken_code[n_taken] = evt_code;
        taken_arg[n_taken]  = int'(evt_arg);
        n_taken = n_taken + 1;
      end
    end
  end

  function automatic int count_taken(input int from, input logic [EVT_CODE_W-1:0] code,
                                     input int arg);
    int n;
    n = 0;
    for (int i = from; i < n_taken; i++)
    if (taken_code[i] == code && (arg < 0 || taken_arg[i] == arg)) n = n + 1;
    return n;
  endfunction

  task automatic wait_iends(input int base, input int n);
    while (mon_iends < base + n) step(1);
  endtask

  // Rails lose their sensors in traffic, cool and hot, two in one cycle and
  // through a trip, and come back
  task automatic test_lost();
    int base;
    int first;
    test_name = "lost";
    quiet();
    therm_setup(16'd4);
    therm_failsafe = 3'd0;
    ack_rate = 1000;
    cap_en = 1'b1;
    cap_pll_mask = 7'h7F;
    power_limit = 16'd3000;
    power_mode = 0;
    strobe_period = 120;
    be_load = 200;
    other_client = 200;
    for (int c = 0; c < N_CLUSTER; c++) act_level[c] = 100;
    do_reset();
    rail_temp_valid = '1;
    step(300);
    for (int r = 0; r < N_RAIL; r++) check_eq($sformatf("rail %0d cool at 7", r), 7, therm_pstate[r]);
    check_eq("no rail lost", 0, therm_lost);

    // Rail 1 lost in traffic: fail-safe P-state 0 next cycle, ceiling after
    first = n_taken;
    rail_lost[1] = 1'b1;
    rail_temp_valid[1] = 1'b0;
    step(1);
    check_eq("rail 1 at the fail-safe the cycle after the loss", 0, therm_pstate[1]);
    check_eq("rail 1 shown lost", 6'b000010, therm_lost);
    check_eq("no STALE pulse of the unit on a loss", 0, irq_stale);
    step(1);
    check_eq("PLL 1 ceiling at entry 0 two cycles after the loss", pstate[1][0].freq,
             ceiling[1]);
    step(10);
    check_eq("one SENSOR_LOST of rail 1", 1, count_taken(first, EVT_SENSOR_LOST, 1));
    check_eq("no other event", 1, n_taken - first);

    // Rail 3 steps down to 4 while hot, then is lost under fail-safes below
    // and above its held P-state 4, which caps it from above
    base = mon_iends;
    rail_temp[3] = 10'd380;
    wait_iends(base, 3);
    check_eq("hot rail 3 three P-states down", 4, therm_pstate[3]);
    step(4);
    check_eq("three THERM_LIMIT events of rail 3", 3, count_taken(first, EVT_THERM_LIMIT, 3));
    therm_failsafe = 3'd2;
    rail_lost[3] = 1'b1;
    rail_temp_valid[3] = 1'b0;
    step(1);
    check_eq("lost hot rail 3 at the fail-safe of 2", 2, therm_pstate[3]);
    check_eq("rail 1 follows the new fail-safe", 2, therm_pstate[1]);
    therm_failsafe = 3'd5;
    step(1);
    check_eq("lost rail 3 held at 4 under a fail-safe of 5", 4, therm_pstate[3]);
    check_eq("lost rail 1, held at 7, follows a fail-safe of 5", 5, therm_pstate[1]);
    therm_failsafe = 3'd1;
    step(1);
    check_eq("lost rail 3 follows a fail-safe of 1", 1, therm_pstate[3]);
    therm_failsafe = 3'd7;
    step(1);
    check_eq("lost rail 3 back at its held 4 under a fail-safe of 7", 4, therm_pstate[3]);
    check_eq("lost rail 1 back at its held 7 under a fail-safe of 7", 7, therm_pstate[1]);
    therm_failsafe = 3'd5;
    step(1);
    check_eq("lost rail 1 at a fail-safe of 5 again", 5, therm_pstate[1]);
    base = mon_iends;
    wait_iends(base, 2);
    step(4);
    check_eq("lost rail 3 stays at its held P-state", 4, therm_pstate[3]);
    check_eq("no THERM_LIMIT from the fail-safe", 3, count_taken(first, EVT_THERM_LIMIT, -1));
    check_eq("one SENSOR_LOST of rail 3", 1, count_taken(first, EVT_SENSOR_LOST, 3));
    check_eq("PLL 3 ceiling at or below entry 4", 1, int'(ceiling[3] <= pstate[3][4].freq));

    // Rails 0 and 4 lost and a sensor stale in one cycle, offered in order
    ack_rate = 0;
    step(4);
    first = n_taken;
    rail_lost[0] = 1'b1;
    rail_lost[4] = 1'b1;
    rail_temp_valid[0] = 1'b0;
    rail_temp_valid[4] = 1'b0;
    sensor_stale[9] = 1'b1;
    step(1);
    check_eq("one STALE pulse for the stale sensor", 1, irq_stale);
    check_eq("rails 0, 1, 3 and 4 shown lost", 6'b011011, therm_lost);
    step(6);
    ack_rate = 1000;
    step(10);
    check_eq("three events taken", 3, n_taken - first);
    check_eq("first SENSOR_LOST of rail 0", 1, int'(taken_code[first] == EVT_SENSOR_LOST &&
                                                    taken_arg[first] == 0));
    check_eq("then SENSOR_LOST of rail 4", 1, int'(taken_code[first+1] == EVT_SENSOR_LOST &&
                                                   taken_arg[first+1] == 4));
    check_eq("then SENSOR_STALE with ARG 0", 1, int'(taken_code[first+2] == EVT_SENSOR_STALE &&
                                                     taken_arg[first+2] == 0));

    // Cool rail 1 and hot rail 3 come back and step on from their lost
    // P-states 5 and 4, just after an interval end so that the next one is a
    // full interval away
    wait_iends(mon_iends, 1);
    first = n_taken;
    rail_lost[1] = 1'b0;
    rail_temp_valid[1] = 1'b1;
    rail_lost[3] = 1'b0;
    rail_temp_valid[3] = 1'b1;
    base = mon_iends;
    step(1);
    check_eq("rail 1 keeps the fail-safe on recovery", 5, therm_pstate[1]);
    check_eq("rail 3 keeps its held P-state on recovery", 4, therm_pstate[3]);
    check_eq("rails 0 and 4 still lost", 6'b010001, therm_lost);
    wait_iends(base, 1);
    check_eq("cool rail 1 one up at the first interval end", 6, therm_pstate[1]);
    check_eq("hot rail 3 one down at the first interval end", 3, therm_pstate[3]);
    wait_iends(base, 3);
    check_eq("cool rail 1 back at 7", 7, therm_pstate[1]);
    check_eq("hot rail 3 at 1", 1, therm_pstate[3]);
    step(4);
    check_eq("THERM_LIMIT of rail 1 after the recovery", 2, count_taken(first, EVT_THERM_LIMIT, 1));
    check_eq("no THERM_LIMIT of rail 3 alone, the lower rail 1 is named", 1,
             count_taken(first, EVT_THERM_LIMIT, 3));

    // A trip holds the lost rails at 0 whatever the fail-safe
    rail_temp[2] = therm_crit;
    step(1);
    rail_temp[2] = 10'd300;
    step(2);
    check_eq("trip set", 1, thermal_trip);
    check_eq("lost rail 0 at 0 after the trip", 0, therm_pstate[0]);
    check_eq("lost rail 4 at 0 after the trip", 0, therm_pstate[4]);
    therm_failsafe = 3'd6;
    step(30);
    check_eq("lost rail 4 stays at 0 under the trip", 0, therm_pstate[4]);
    rail_lost = '0;
    rail_temp_valid = '1;
    do_reset();
    step(2);
    check_eq("no rail lost after a reset", 0, therm_lost);
    check_eq("rail 0 at 7 after a reset", 7, therm_pstate[0]);
    therm_failsafe = 3'd0;
    quiet();
    cap_en = 1'b0;
    step(20);
  endtask

  // Steps with every PLL capped, under break-even requests in every cycle and
  // the estimation client requesting in every cycle. Every grant comes within
  // 22 cycles of its request, so each of the ten operations adds at most 22
  // cycles to the 62 of a free datapath.
  localparam int STEP_FREE = 62;
  localparam int STEP_BOUND = STEP_FREE + 10 * 22;

  task automatic test_storm_steps();
    test_name = "storm_steps";
    quiet();
    wait_idle_step();
    cap_en = 1'b1;
    random_loop_settings();
    power_limit = 16'd2000;
    cap_pll_mask = '1;
    cap_min_step = '0;
    power_mode = 0;
    m_step_worst = 0;
    m_steps_timed = 0;
    be_load = 1000;
    other_client = 1000;
    strobe_period = 400;
    step(400 * (SHORT ? 8 : 40));
    wait_idle_step();
    $display("MEASURE cap storm: %0d steps with seven PLLs, longest %0d cycles from the strobe",
             m_steps_timed, m_step_worst);
    check_eq("storm steps with seven PLLs taken", 1, m_steps_timed >= (SHORT ? 6 : 36));
    check_eq($sformatf("storm step within %0d cycles", STEP_BOUND), 1, m_step_worst <= STEP_BOUND);
    check_eq("storm steps longer than on a free datapath", 1, m_step_worst > STEP_FREE);
    quiet();
    cap_en = 1'b0;
    step(20);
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
    cov_steps = 0;
    cov_held = 0;
    cov_inband = 0;
    cov_floor_stop = 0;
    cov_clamp = 0;
    cov_kept_word = 0;
    cov_sat = 0;
    cov_therm_change = 0;
    cov_throttle_set = 0;
    cov_evt = 0;
    cov_abort = 0;
    cov_lost = 0;
    m_step_worst = 0;
    m_steps_timed = 0;
    forced = 1'b0;
    trace_on = $test$plusargs("trace");
    strobe_req = 1'b0;
    rst_n = 1'b0;
    tick_period = 10;
    be_load = 0;
    other_client = 0;
    be_ctx_next = 0;
    be_req = 1'b0;
    be_req_ctx = '0;
    be_shadow = '0;
    other_req = 1'b0;
    other_op = '0;
    strobe_phase = 0;
    quiet();
    cap_en = 1'b0;
    cap_pll_mask = 7'h0F;
    power_limit = 16'hFFFF;
    pi_kp = 12'h040;
    pi_ki = 12'h010;
    pi_band = 8'h04;
    cap_min_step = 12'h010;
    therm_hot = 10'h168;
    therm_hyst = 10'h014;
    therm_crit = 10'h1A4;
    therm_interval = 16'd8;
    cur_weight = {6'd8, 6'd4, 6'd2, 6'd1};
    cur_limit = {N_CLUSTER{12'hFFF}};
    cur_hyst = 12'h010;
    random_tables();
    pkg_power = '0;
    pkg_power_valid = 1'b0;
    rail_temp = '0;
    rail_temp_valid = '0;
    sensor_stale = '0;
    rail_lost = '0;
    therm_failsafe = '0;
    core_activity = '0;
    pll_relock = '0;
    rail_vid = '0;
    evt_ack = 1'b0;
    step(2);
    do_reset();

    test_pi_random(SHORT ? 60 : 400);
    test_windup();
    test_hold();
    test_throttle();
    test_thermal();
    test_disable();
    test_reset_enabled();
    test_mixed(SHORT ? 8000 : 40000);
    test_disable_sweep();
    test_therm_interval_zero();
    test_lost();
    test_storm_steps();

    $display("COVER steps %0d, held %0d, in band %0d, floor stops %0d, clamps %0d", cov_steps,
             cov_held, cov_inband, cov_floor_stop, cov_clamp);
    $display("COVER kept words %0d, sat rises %0d, thermal changes %0d, throttle sets %0d",
             cov_kept_word, cov_sat, cov_therm_change, cov_throttle_set);
    $display("COVER events offered %0d, disabled steps %0d, rail losses %0d", cov_evt, cov_abort,
             cov_lost);
    $display("RESULT cap: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
