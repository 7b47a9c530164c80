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
  int                cov_stale;
  int                cov_valid_rails;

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
    if (s == N_SENSOR - 1) begin
      for (int q = 0; q < N_RAIL; q++) begin
        m_out_valid[q] = m_any[q];
        m_out_temp[q]  = m_any[q] ? m_max[q] : 0;
        if (m_any[q]) cov_valid_rails = cov_valid_rails + 1;
        m_any[q] = 1'b0;
        m_max[q] = 0;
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

  always @(negedge clk) begin
    logic [N_SENSOR*TEMP_W-1:0] temp_flat;
    temp_flat = sensor_temp;
    for (int s = 0; s < N_SENSOR; s++) begin
      sensor_valid[s] = chance(valid_rate[s]) != 0;
      if (sensor_valid[s] || chance(200) != 0) temp_flat[s*TEMP_W+:TEMP_W] = TEMP_W'($urandom);
    end
    sensor_temp = temp_flat;
  end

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
    step(2);
    do_reset();

    test_random(SHORT ? 20 : 60);
    if (!SHORT) test_saturation();

    $display("COVER stale rises %0d, rail readings published %0d", cov_stale, cov_valid_rails);
    $display("RESULT sensor: %0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
