// =============================================================================
// tb_sensor.sv : sensor front end testbench
// =============================================================================

`timescale 1ns / 100ps

module tb_sensor;
  import pnc_pkg::*;
  import pnc_model_est_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_REPORTS = 40;
  localparam int SEED_DEFAULT = 20263;
`ifdef __ICARUS__
  // Icarus leaves out the 65535-tick saturation run to stay near a minute
  localparam logic SHORT = 1'b1;
`else
  localparam logic SHORT = 1'b0;
`endif

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================
  logic                            clk;
  logic                            rst_n;
  logic                            tick;
  logic [N_SENSOR-1:0][TEMP_W-1:0] sensor_temp;
  logic [N_SENSOR-1:0]             sensor_valid;
  logic [N_SENSOR-1:0][RAIL_W-1:0] sensor_map;
  logic [   DUR_W-1:0]             stale_ticks;
  logic [  N_RAIL-1:0][TEMP_W-1:0] rail_temp;
  logic [  N_RAIL-1:0]             rail_temp_valid;
  logic [  N_RAIL-1:0]             rail_lost;
  logic [N_SENSOR-1:0]             sensor_stale;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pnc_sensor u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_tick           (tick),
      .i_sensor_temp    (sensor_temp),
      .i_sensor_valid   (sensor_valid),
      .i_sensor_map     (sensor_map),
      .i_stale_ticks    (stale_ticks),
      .o_rail_temp      (rail_temp),
      .o_rail_temp_valid(rail_temp_valid),
      .o_rail_lost      (rail_lost),
      .o_sensor_stale   (sensor_stale)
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

  task automatic fail_check(input string what);
    n_fail = n_fail + 1;
    if (n_reports < MAX_REPORTS)
      $display("FAIL [%s] cycle %0d (%0d after reset): %s", test_name, cyc, mc, what);
    n_reports = n_reports + 1;
  endtask

  task automatic check_eq_int(input string what, input int expected, input int seen);
    if (expected == seen) n_pass = n_pass + 1;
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
      $display("RESULT sensor: %0d passed, %0d failed", n_pass, n_fail);
      $finish;
    end
  end

  // ===========================================================================
  // Reference model, cycle by cycle
  // ===========================================================================
  logic [TEMP_W-1:0] m_reading       [N_SENSOR];
  logic              m_seen          [N_SENSOR];
  int                m_age           [N_SENSOR];
  logic              m_stale         [N_SENSOR];
  logic              m_valid_q       [N_SENSOR];
  int                m_max           [  N_RAIL];
  logic              m_any           [  N_RAIL];
  int                m_out_temp      [  N_RAIL];
  logic              m_out_valid     [  N_RAIL];
  logic              m_fresh         [  N_RAIL];
  logic              m_out_lost      [  N_RAIL];
  int                cov_stale;
  int                cov_valid_rails;
  int                cov_lost;

  task automatic model_reset();
    mc = 0;
    for (int s = 0; s < N_SENSOR; s++) begin
      m_reading[s] = '0;
      m_seen[s] = 1'b0;
      m_age[s] = 0;
      m_stale[s] = 1'b0;
      m_valid_q[s] = 1'b0;
    end
    for (int r = 0; r < N_RAIL; r++) begin
      m_max[r] = 0;
      m_any[r] = 1'b0;
      m_out_temp[r] = 0;
      m_out_valid[r] = 1'b0;
      m_fresh[r] = 1'b0;
      m_out_lost[r] = 1'b0;
    end
  endtask

  task automatic model_cycle();
    int s;
    int r;
    logic [N_SENSOR*RAIL_W-1:0] map_flat;
    logic [N_SENSOR*TEMP_W-1:0] temp_flat;

    // Compare the outputs of this cycle
    for (int q = 0; q < N_RAIL; q++) begin
      if (rail_temp_valid[q] !== m_out_valid[q] || rail_temp[q] !== TEMP_W'(m_out_temp[q]))
        fail_check($sformatf(
                   "rail %0d: expected valid=%0b temp=%0d, seen valid=%0b temp=%0d",
                   q,
                   m_out_valid[q],
                   m_out_temp[q],
                   rail_temp_valid[q],
                   rail_temp[q]
                   ));
      else n_pass = n_pass + 1;
      if (rail_lost[q] !== m_out_lost[q])
        fail_check($sformatf("lost of rail %0d: expected %0b, seen %0b", q, m_out_lost[q],
                             rail_lost[q]));
      else n_pass = n_pass + 1;
    end
    for (int q = 0; q < N_SENSOR; q++) begin
      if (sensor_stale[q] !== m_stale[q])
        fail_check($sformatf(
                   "stale of sensor %0d: expected %0b, seen %0b", q, m_stale[q], sensor_stale[q]));
      else n_pass = n_pass + 1;
    end

    // Scan with the state of this cycle
    map_flat = sensor_map;
    s = mc % N_SENSOR;
    r = int'(map_flat[s*RAIL_W+:RAIL_W]);
    if (r < N_RAIL && m_seen[s] && !m_stale[s]) begin
      if (!m_any[r] || int'(m_reading[s]) > m_max[r]) m_max[r] = int'(m_reading[s]);
      m_any[r] = 1'b1;
    end
    // A sensor that has not reported yet still keeps its rail from being lost
    if (r < N_RAIL && !m_stale[s]) m_fresh[r] = 1'b1;
    if (s == N_SENSOR - 1) begin
      for (int q = 0; q < N_RAIL; q++) begin
        m_out_valid[q] = m_any[q];
        m_out_temp[q]  = m_any[q] ? m_max[q] : 0;
        if (m_any[q]) cov_valid_rails = cov_valid_rails + 1;
        if (stale_ticks != 0 && !m_fresh[q] && !m_out_lost[q]) cov_lost = cov_lost + 1;
        m_out_lost[q] = (stale_ticks != 0) && !m_fresh[q];
        m_any[q] = 1'b0;
        m_max[q] = 0;
        m_fresh[q] = 1'b0;
      end
    end

    // Per-sensor state
    temp_flat = sensor_temp;
    for (int q = 0; q < N_SENSOR; q++) begin
      if (sensor_valid[q]) begin
        m_reading[q] = temp_flat[q*TEMP_W+:TEMP_W];
        m_seen[q] = 1'b1;
      end
      // The age follows the strobe of the cycle before
      if (m_valid_q[q]) begin
        m_age[q] = 0;
      end else if (tick && m_age[q] < AGE_MAX) begin
        m_age[q] = m_age[q] + 1;
      end
      m_valid_q[q] = sensor_valid[q];
      if (!m_stale[q] && stale_ticks != 0 && m_age[q] >= int'(stale_ticks))
        cov_stale = cov_stale + 1;
      m_stale[q] = (stale_ticks != 0) && (m_age[q] >= int'(stale_ticks));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_cycle();
      mc = mc + 1;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int tick_period;
  int tick_phase;
  int valid_rate  [N_SENSOR];

  always @(posedge clk) begin
    if (tick_phase + 1 >= tick_period) tick_phase <= 0;
    else tick_phase <= tick_phase + 1;
  end

  assign tick = rst_n && (tick_phase == tick_period - 1);

  // A pulse request gives one valid reading at the next falling edge
  logic [N_SENSOR-1:0] pulse_req;

  always @(negedge clk) begin
    logic [N_SENSOR*TEMP_W-1:0] temp_flat;
    temp_flat = sensor_temp;
    for (int s = 0; s < N_SENSOR; s++) begin
      sensor_valid[s] = (chance(valid_rate[s]) != 0) || pulse_req[s];
      pulse_req[s] = 1'b0;
      if (sensor_valid[s] || chance(200) != 0) temp_flat[s*TEMP_W+:TEMP_W] = TEMP_W'($urandom);
    end
    sensor_temp = temp_flat;
  end

  // ===========================================================================
  // Monitor of the directed lost-rail cases
  // ===========================================================================
  // Cycles are counted from the first cycle after reset. The expected cycles
  // are worked out from the recorded ticks, strobes and map writes with the
  // rules of the sensor front end, not from the model above.
  localparam int MAX_TICKS = 8192;

  int                         dc;
  int                         tick_at       [MAX_TICKS];
  int                         n_ticks;
  int                         last_valid    [ N_SENSOR];
  logic [         TEMP_W-1:0] last_reading  [ N_SENSOR];
  int                         stale_rise    [ N_SENSOR];
  logic [       N_SENSOR-1:0] stale_prev;
  int                         lost_rise     [   N_RAIL];
  int                         lost_fall     [   N_RAIL];
  int                         n_lost_rise   [   N_RAIL];
  logic [         N_RAIL-1:0] lost_prev;
  logic [         N_RAIL-1:0] lost_ever;
  logic [         N_RAIL-1:0] valid_at_fall;
  logic [  N_RAIL*TEMP_W-1:0] temp_at_fall;
  logic [N_SENSOR*RAIL_W-1:0] map_prev;
  int                         map_write_at;
  int                         ticks_zero_at;

  task automatic mon_clear();
    n_ticks = 0;
    lost_ever = '0;
    for (int r = 0; r < N_RAIL; r++) begin
      lost_rise[r] = -1;
      lost_fall[r] = -1;
      n_lost_rise[r] = 0;
    end
    for (int q = 0; q < N_SENSOR; q++) stale_rise[q] = -1;
    map_write_at = -1;
    ticks_zero_at = -1;
  endtask

  always @(posedge clk) begin
    logic [N_SENSOR*TEMP_W-1:0] temp_flat;
    logic [  N_RAIL*TEMP_W-1:0] rail_flat;
    if (!rst_n) begin
      dc = 0;
      lost_prev = '0;
      stale_prev = '0;
      map_prev = sensor_map;
      for (int q = 0; q < N_SENSOR; q++) last_valid[q] = -2;
      mon_clear();
    end else begin
      temp_flat = sensor_temp;
      rail_flat = rail_temp;
      if (tick && n_ticks < MAX_TICKS) begin
        tick_at[n_ticks] = dc;
        n_ticks = n_ticks + 1;
      end
      for (int q = 0; q < N_SENSOR; q++)
      if (sensor_valid[q]) begin
        last_valid[q]   = dc;
        last_reading[q] = temp_flat[q*TEMP_W+:TEMP_W];
      end
      for (int r = 0; r < N_RAIL; r++) begin
        if (rail_lost[r] && !lost_prev[r]) begin
          lost_rise[r] = dc;
          n_lost_rise[r] = n_lost_rise[r] + 1;
        end
        if (!rail_lost[r] && lost_prev[r]) begin
          lost_fall[r] = dc;
          valid_at_fall[r] = rail_temp_valid[r];
          temp_at_fall[r*TEMP_W+:TEMP_W] = rail_flat[r*TEMP_W+:TEMP_W];
        end
      end
      for (int q = 0; q < N_SENSOR; q++)
      if (sensor_stale[q] && !stale_prev[q] && stale_rise[q] < 0) stale_rise[q] = dc;
      stale_prev = sensor_stale;
      lost_ever = lost_ever | rail_lost;
      lost_prev = rail_lost;
      if (sensor_map != map_prev) map_write_at = dc;
      map_prev = sensor_map;
      if (stale_ticks == 0 && ticks_zero_at < 0) ticks_zero_at = dc;
      dc = dc + 1;
    end
  end

  // First cycle in which sensor s shows stale after its last strobe, for a
  // limit of t ticks: the t-th tick from two cycles after the strobe on
  function automatic int expect_stale(input int s, input int t);
    int n;
    n = 0;
    for (int i = 0; i < n_ticks; i++) begin
      if (tick_at[i] >= last_valid[s] + 2) begin
        n = n + 1;
        if (n == t) return tick_at[i] + 1;
      end
    end
    return -1;
  endfunction

  // First scan end + 1 at which each listed sensor is visited at or after
  // its cycle in scan_from
  int scan_from[N_SENSOR];

  function automatic int expect_scan(input logic [N_SENSOR-1:0] sensors);
    int j;
    int need;
    j = 0;
    for (int q = 0; q < N_SENSOR; q++) begin
      if (sensors[q]) begin
        need = (scan_from[q] - q + N_SENSOR - 1) / N_SENSOR;
        if (scan_from[q] - q <= 0) need = 0;
        if (need > j) j = need;
      end
    end
    return N_SENSOR * j + N_SENSOR;
  endfunction

  task automatic step(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic random_map();
    logic [N_SENSOR*RAIL_W-1:0] flat;
    for (int s = 0; s < N_SENSOR; s++)
      flat[s*RAIL_W+:RAIL_W] = (chance(100) != 0) ? RAIL_W'($urandom_range(7, 6)) :
          RAIL_W'($urandom_range(N_RAIL - 1, 0));
    sensor_map = flat;
  endtask

  task automatic random_rates();
    for (int s = 0; s < N_SENSOR; s++) begin
      case ($urandom_range(
          4, 0
      ))
        0: valid_rate[s] = 0;
        1: valid_rate[s] = 1000;
        2: valid_rate[s] = 2;
        default: valid_rate[s] = $urandom_range(100, 0);
      endcase
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step($urandom_range(4, 1));
    rst_n = 1'b1;
  endtask

  // Random readings, maps, stale limits and resets
  task automatic test_random(input int rounds);
    test_name = "random";
    for (int i = 0; i < rounds; i++) begin
      random_map();
      random_rates();
      tick_period = $urandom_range(8, 1);
      case ($urandom_range(
          3, 0
      ))
        0: stale_ticks = '0;
        1: stale_ticks = 16'd1;
        default: stale_ticks = 16'($urandom_range(60, 2));
      endcase
      step($urandom_range(800, 100));
      if (chance(200) != 0) stale_ticks = 16'($urandom_range(60, 0));
      step($urandom_range(300, 1));
      if (chance(150) != 0) do_reset();
    end
  endtask

  // Ages saturate at 65535 and a limit of 65535 still goes stale
  task automatic test_saturation();
    test_name = "saturation";
    do_reset();
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 0;
    stale_ticks = 16'hFFFF;
    tick_period = 1;
    step(65540);
    stale_ticks = 16'hFFFE;
    step(20);
    valid_rate[3] = 1000;
    step(40);
  endtask

  function automatic logic [N_SENSOR-1:0] rail_sensors(input int r);
    logic [N_SENSOR*RAIL_W-1:0] flat;
    logic [      N_SENSOR-1:0] mask;
    flat = sensor_map;
    for (int q = 0; q < N_SENSOR; q++) mask[q] = int'(flat[q*RAIL_W+:RAIL_W]) == r;
    return mask;
  endfunction

  task automatic quiet_sensors();
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 0;
    pulse_req = '0;
  endtask

  // No sensor reports after a reset: no rail is lost before its sensors go
  // stale, and every rail is lost at the first scan that sees them all stale
  task automatic test_lost_boot();
    int exp_stale;
    int exp_lost;
    test_name = "lost_boot";
    quiet_sensors();
    sensor_map = 48'o5544333222111000;
    stale_ticks = 16'd12;
    tick_period = 3;
    do_reset();
    step(12 * 3 + 80);
    exp_stale = expect_stale(0, 12);
    for (int s = 0; s < N_SENSOR; s++) scan_from[s] = exp_stale;
    for (int s = 0; s < N_SENSOR; s++)
      check_eq_int($sformatf("silent sensor %0d stale from the cycle after the 12th tick", s),
                   exp_stale, stale_rise[s]);
    for (int r = 0; r < N_RAIL; r++) begin
      exp_lost = expect_scan(rail_sensors(r));
      check_eq_int($sformatf("rail %0d first lost at the scan after its sensors go stale", r),
                   exp_lost, lost_rise[r]);
      check_eq_int($sformatf("rail %0d lost once", r), 1, n_lost_rise[r]);
      check_eq_int($sformatf("rail %0d lost at most 31 cycles after the stale flags", r), 1,
                   int'(exp_lost - exp_stale >= 1 && exp_lost - exp_stale <= 31));
    end
  endtask

  // Rails 2 and 5 lose every sensor in traffic, one sensor of rail 2 reports
  // once and goes stale again, then all report again
  task automatic test_lost_traffic();
    logic [N_SENSOR-1:0] rail2;
    logic [N_SENSOR-1:0] rail5;
    logic [N_SENSOR-1:0] one;
    int exp_lost2;
    int exp_lost5;
    int exp_fall;
    int exp_again;
    test_name = "lost_traffic";
    quiet_sensors();
    sensor_map = 48'o5544333222111000;
    stale_ticks = 16'd5;
    tick_period = 6;
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 200;
    do_reset();
    step(400);
    check_eq_int("no rail lost while every sensor reports", 0, int'(lost_ever));
    rail2 = 16'h01C0;
    rail5 = 16'hC000;
    for (int s = 0; s < N_SENSOR; s++) if (rail2[s] || rail5[s]) valid_rate[s] = 0;
    step(5 * 6 + 80);
    for (int s = 0; s < N_SENSOR; s++) scan_from[s] = expect_stale(s, 5);
    exp_lost2 = expect_scan(rail2);
    exp_lost5 = expect_scan(rail5);
    check_eq_int("rail 2 lost at the scan after its last sensor is stale", exp_lost2,
                 lost_rise[2]);
    check_eq_int("rail 5 lost at the scan after its last sensor is stale", exp_lost5,
                 lost_rise[5]);
    check_eq_int("rails 0, 1, 3 and 4 never lost", 0, int'(lost_ever & 6'b011011));

    // One reading of sensor 7 brings rail 2 back with that reading
    pulse_req[7] = 1'b1;
    step(40);
    for (int s = 0; s < N_SENSOR; s++) scan_from[s] = last_valid[s] + 2;
    one = 16'h0080;
    exp_fall = expect_scan(one);
    check_eq_int("rail 2 leaves the lost state at the scan after the reading", exp_fall,
                 lost_fall[2]);
    check_eq_int("rail 2 temperature valid as it leaves the lost state", 1,
                 int'(valid_at_fall[2]));
    check_eq_int("rail 2 temperature is the new reading", int'(last_reading[7]),
                 int'(temp_at_fall[2*TEMP_W+:TEMP_W]));
    check_eq_int("rail 5 still lost", 1, int'(rail_lost[5]));

    // Sensor 7 goes stale again and rail 2 is lost a second time
    step(5 * 6 + 60);
    for (int s = 0; s < N_SENSOR; s++) scan_from[s] = expect_stale(s, 5);
    exp_again = expect_scan(rail2);
    check_eq_int("rail 2 lost again when sensor 7 goes stale", exp_again, lost_rise[2]);
    check_eq_int("rail 2 lost twice", 2, n_lost_rise[2]);

    // Every sensor reports again
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 200;
    step(200);
    check_eq_int("every rail back from the lost state", 0, int'(rail_lost));
  endtask

  // Two of the three sensors of rail 1 stop: the rail is never lost
  task automatic test_lost_partial();
    test_name = "lost_partial";
    quiet_sensors();
    sensor_map = 48'o5544333222111000;
    stale_ticks = 16'd4;
    tick_period = 2;
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 1000;
    do_reset();
    step(100);
    valid_rate[3] = 0;
    valid_rate[5] = 0;
    step(300);
    check_eq_int("sensors 3 and 5 stale", 1, int'(sensor_stale[3] && sensor_stale[5]));
    check_eq_int("rail 1 with one reporting sensor never lost", 0, int'(lost_ever));
  endtask

  // A map write that leaves rail 4 without sensors makes it lost at the
  // next scan, and a stale limit of 0 clears it at the next scan end
  task automatic test_lost_map();
    logic [N_SENSOR-1:0] moved;
    int exp_lost;
    int exp_clear;
    test_name = "lost_map";
    quiet_sensors();
    sensor_map = 48'o5544333222111000;
    stale_ticks = 16'd100;
    tick_period = 4;
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 300;
    do_reset();
    step(100 + $urandom_range(15, 0));
    sensor_map = 48'o5533333222111000;
    step(60);
    moved = 16'h3000;
    for (int s = 0; s < N_SENSOR; s++) scan_from[s] = map_write_at;
    exp_lost = expect_scan(moved);
    check_eq_int("rail 4 lost at the first scan after it loses its sensors", exp_lost,
                 lost_rise[4]);
    check_eq_int("no other rail lost", 0, int'(lost_ever & 6'b101111));
    stale_ticks = 16'd0;
    step(40);
    exp_clear = N_SENSOR * ((ticks_zero_at + N_SENSOR) / N_SENSOR);
    check_eq_int("a stale limit of 0 clears the lost rail at the next scan end", exp_clear,
                 lost_fall[4]);
    stale_ticks = 16'd100;
    step(40);
    check_eq_int("rail 4 lost again with the limit restored", 1, int'(rail_lost[4]));
    sensor_map = 48'o5544333222111000;
    step(40);
    check_eq_int("rail 4 back with its sensors", 0, int'(rail_lost[4]));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    void'($urandom(seed));
    n_pass = 0;
    n_fail = 0;
    n_reports = 0;
    cyc = 0;
    cov_stale = 0;
    cov_valid_rails = 0;
    test_name = "init";
    rst_n = 1'b0;
    tick_period = 3;
    tick_phase = 0;
    sensor_temp = '0;
    sensor_valid = '0;
    sensor_map = 48'o5544333222111000;
    stale_ticks = 16'h0100;
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 50;
    pulse_req = '0;
    cov_lost = 0;
    step(2);
    do_reset();

    test_lost_boot();
    test_lost_traffic();
    test_lost_partial();
    test_lost_map();
    for (int s = 0; s < N_SENSOR; s++) valid_rate[s] = 50;

    test_random(SHORT ? 20 : 60);
    if (!SHORT) test_saturation();

    $display("COVER stale rises %0d, rail readings published %0d, rails lost %0d", cov_stale,
             cov_valid_rails, cov_lost);
    $display("RESULT sensor: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
