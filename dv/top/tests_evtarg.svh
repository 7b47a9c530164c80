// =============================================================================
// tests_evtarg.svh : rail and PLL numbers of timeout events
// =============================================================================

// =============================================================================
// Log entries
// =============================================================================
// LOG_DATA fields: VALID 31, ARG 30:28, CODE 27:23, SOURCE 22:18, TIME 17:0
localparam int EA_LOG_N = 40;
localparam int EA_LIMIT = 4;

int ea_code   [EA_LOG_N];
int ea_arg    [EA_LOG_N];
int ea_source [EA_LOG_N];
int ea_n;

task automatic ea_log_read();
  logic [31:0] data;
  int          n;
  ea_n = 0;
  n    = 0;
  do begin
    reg_rd(R_LOG_DATA, data);
    if (data[31] && ea_n < EA_LOG_N) begin
      ea_arg[ea_n]    = int'(data[30:28]);
      ea_code[ea_n]   = int'(data[27:23]);
      ea_source[ea_n] = int'(data[22:18]);
      ea_n++;
    end
    n++;
  end while (data[31] && n < EA_LOG_N);
endtask

// ARG is the rail of TO_RAIL, THERM_LIMIT and SENSOR_LOST, the PLL of
// TO_PLL, and 0 for every other code
function automatic logic ea_arg_named(input int code);
  return code == EVT_TO_RAIL || code == EVT_TO_PLL || code == EVT_THERM_LIMIT
      || code == EVT_SENSOR_LOST;
endfunction

// Every entry of code from source 27 names the expected number, at least
// one is logged, and every entry whose code carries no number reads ARG 0
task automatic ea_log_check(input int code, input int number, input string what);
  int n_hit;
  int n_wrong;
  int n_zero_bad;
  ea_log_read();
  n_hit      = 0;
  n_wrong    = 0;
  n_zero_bad = 0;
  for (int i = 0; i < ea_n; i++) begin
    if (ea_code[i] == code && ea_source[i] == EVT_SRC_PKG) begin
      n_hit++;
      if (ea_arg[i] != number) begin
        n_wrong++;
        $display("  entry %0d: code %0d from source %0d reads ARG %0d, expected %0d", i, ea_code[i],
                 ea_source[i], ea_arg[i], number);
      end
    end else if (!ea_arg_named(ea_code[i]) && ea_arg[i] != 0) begin
      n_zero_bad++;
      $display("  entry %0d: code %0d from source %0d reads ARG %0d, expected 0", i, ea_code[i],
               ea_source[i], ea_arg[i]);
    end
  end
  if (n_hit == 0)
    for (int i = 0; i < ea_n; i++)
    $display("  entry %0d: code %0d source %0d ARG %0d", i, ea_code[i], ea_source[i], ea_arg[i]);
  check(n_hit > 0, $sformatf("%s: event code %0d logged by source %0d", what, code, EVT_SRC_PKG));
  check_eq($sformatf("%s: every such entry names %0d in ARG", what, number), 0, n_wrong);
  check_eq($sformatf("%s: every other entry reads ARG 0", what), 0, n_zero_bad);
endtask

// =============================================================================
// Test: evt_arg_rail
// =============================================================================
// Each rail in turn has its regulator acknowledge withheld while it is
// raised, so its request times out and TO_RAIL is logged. Rails 1 to 4 have
// every domain off and are raised by their floor. Rail 0 is raised by a
// P-state of PLL 0 and rail 5 by one of the uncore PLL, whose domains run
// from boot. The withhold is released after the first timeout, so the next
// request completes.
task automatic t_evt_arg_rail();
  logic [31:0] floor0;
  logic [31:0] floor1;
  logic [31:0] pstate;
  int          start;
  int          n;
  string       what;

  wait_boot("evt_arg_rail");
  reg_wr(R_TIMEOUT3, {16'h0800, 16'(EA_LIMIT)});
  floor0 = 32'h3030_3030;
  floor1 = 32'h0000_3030;
  pstate = 32'h0444_4444;
  for (int r = 0; r < N_RAIL; r++) begin
    what = $sformatf("evt_arg_rail rail %0d", r);
    wait_cycles(40);
    reg_wr(R_LOG_CTRL, 32'h1);
    start            = u_chk.rail_timeouts[r];
    rail_withhold[r] = 1'b1;

    // Raise
    if (r == RAIL_CL0) begin
      pstate[4*PLL_CL0+:3] = 3'd5;
      reg_wr(R_PSTATE_REQ, pstate);
    end else if (r == RAIL_SOC) begin
      pstate[4*PLL_UNCORE+:3] = 3'd6;
      reg_wr(R_PSTATE_REQ, pstate);
    end else if (r < 4) begin
      floor0[8*r+:8] = 8'h38;
      reg_wr(R_RAIL_FLOOR0, floor0);
    end else begin
      floor1[7:0] = 8'h38;
      reg_wr(R_RAIL_FLOOR0 + 4, floor1);
    end

    // First timeout, then the retry completes
    n = 0;
    while (u_chk.rail_timeouts[r] == start && n < 2000) begin
      @(posedge i_clk);
      n++;
    end
    check(u_chk.rail_timeouts[r] > start, $sformatf("%s: the withheld request times out", what));
    rail_withhold[r] = 1'b0;
    n = 0;
    while (!(o_rail_req[r] && i_rail_ack[r]) && n < 2000) begin
      @(posedge i_clk);
      n++;
    end
    check(n < 2000, $sformatf("%s: the request after the release is acknowledged", what));
    wait_cycles(60);
    ea_log_check(EVT_TO_RAIL, r, what);
  end
endtask

// =============================================================================
// Test: evt_arg_pll
// =============================================================================
// Each PLL in turn is raised from P-state 4 with its lock withheld after
// the update, so the update times out and TO_PLL is logged. The uncore PLL
// already follows cluster 0 to the word of P-state 5, so it goes to 6. A domain
// of every PLL runs first: clusters 1 to 3 are woken, and the GPU and NPU
// are held on by DOM_ON. The withhold is then released and the PLL relocks.
task automatic t_evt_arg_pll();
  logic [31:0]       pstate;
  logic [FREQ_W-1:0] word;
  int                entry;
  int                start;
  int                n;
  int                spent;
  string             what;

  wait_boot("evt_arg_pll");
  reg_wr(R_TIMEOUT3, {16'(EA_LIMIT), 16'h1000});
  for (int c = 1; c < N_CLUSTER; c++) cluster_up(c, "evt_arg_pll");
  reg_wr(R_DOM_ON, (32'h1 << DOM_GPU) | (32'h1 << DOM_NPU));
  wait_running_mask((N_DOM'(1) << DOM_GPU) | (N_DOM'(1) << DOM_NPU), 3000, spent);
  check(spent < 3000, "evt_arg_pll: GPU and NPU reach running");
  pstate = 32'h0444_4444;
  for (int p = 0; p < N_PLL; p++) begin
    what = $sformatf("evt_arg_pll PLL %0d", p);
    wait_cycles(40);
    reg_wr(R_LOG_CTRL, 32'h1);
    start           = u_chk.pll_timeouts[p];
    pll_withhold[p] = 1'b1;
    entry           = (p == PLL_UNCORE) ? 6 : 5;
    word            = FREQ_W'(12'h080 * (entry + 1));
    pstate[4*p+:3]  = 3'(entry);
    reg_wr(R_PSTATE_REQ, pstate);

    n = 0;
    while (u_chk.pll_timeouts[p] == start && n < 3000) begin
      @(posedge i_clk);
      n++;
    end
    check(u_chk.pll_timeouts[p] > start, $sformatf("%s: the withheld update times out", what));
    pll_withhold[p] = 1'b0;
    n = 0;
    while (!(i_pll_lock[p] && !o_pll_update[p] && o_pll_freq[p] == word) && n < 3000) begin
      @(posedge i_clk);
      #1;
      n++;
    end
    check(n < 3000, $sformatf("%s: the PLL relocks at the word of P-state %0d", what, entry));
    wait_cycles(60);
    ea_log_check(EVT_TO_PLL, p, what);
  end
endtask
