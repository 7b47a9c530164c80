// =============================================================================
// tests_latency.svh : wake, exit and decision latency targets
// =============================================================================

// =============================================================================
// Test: lat_clkgate
// =============================================================================
// Wake from clock gate: the domain clock enable must read high within 6
// cycles of the interrupt pin. Latency is the number of i_clk edges from the
// cycle in which the pin rises to the first cycle with the enable high.
task automatic t_lat_clkgate();
  int spent;
  int idle_at;
  int p;
  int at;
  int at_l2;
  int worst;
  wait_boot("lat_clkgate");
  set_modes(MODE_NEVER, MODE_NEVER, MODE_FIXED, MODE_FIXED);
  note(
      "observation: o_dom_clk_en of the core at the pin, counted in i_clk edges from the cycle in which i_core_irq rises");

  // Core 0 clock gated, its L2 running
  worst = 0;
  for (int i = 0; i < 3; i++) begin
    core_enter_wfi(16'h0001, idle_at);
    wait_core_gated(0, 600, spent);
    check(core_is_gated(0), "core 0 clock gated in mode never");
    wait_cycles(50 + 37 * i);
    raise_irq(0, p);
    wait_clk_en(0, 50, at);
    if (at - p > worst) worst = at - p;
    wait_running_mask(N_DOM'(1), 100, spent);
    wait_cycles(5);
    i_core_irq[0] = 1'b0;
    wait_cycles(10);
  end
  measure("lat_clkgate_wake_l2_running_cycles", worst);
  check_le("wake from clock gate, L2 running: clock enable within 6 cycles", 6, worst);

  // Cluster 1 clock gated with its L2 clock gated too
  cluster_up(1, "lat_clkgate");
  worst = 0;
  for (int i = 0; i < 3; i++) begin
    core_enter_wfi(16'h00F0, idle_at);
    spent = 0;
    while (o_dom_clk_en[DOM_L2_0+1] && spent < 2000) begin
      @(posedge i_clk);
      #1;
      spent++;
    end
    check(!o_dom_clk_en[DOM_L2_0+1], "L2 1 clock gated after its four cores");
    for (int c = 4; c < 8; c++) check(core_is_gated(c), $sformatf("core %0d clock gated", c));
    wait_cycles(40 + 29 * i);
    raise_irq(5, p);
    wait_clk_en(5, 50, at);
    at_l2 = rec_find(DOM_L2_0 + 1, 0, ST_CLK_1, 0);
    if (at - p > worst) worst = at - p;
    check(o_dom_clk_en[DOM_L2_0+1] === 1'b1, "L2 1 clock on no later than core 5's");
    wait_running_mask(N_DOM'(1) << 5, 100, spent);
    wait_cycles(5);
    i_core_irq[5] = 1'b0;
    for (int c = 4; c < 8; c++) if (c != 5) i_core_irq[c] = 1'b1;
    wait_running_mask(N_DOM'(16'h00F0), 200, spent);
    wait_cycles(5);
    i_core_irq = '0;
    wait_cycles(10);
  end
  measure("lat_clkgate_wake_l2_gated_cycles", worst);
  check_le("wake from clock gate, L2 clock gated: clock enable within 6 cycles", 6, worst);
endtask

// =============================================================================
// Test: lat_exit
// =============================================================================
// Power-gated exit of core 5 with its ancestors running or off, up to the
// four-level chain of core, L2, LLC and fabric. Every handshake model on the
// path (switch segments, save, restore, quiesce) answers after D cycles, and
// each case is run with D = 1 and D = 2. The exit time is measured from the
// cycle in which the interrupt pin rises to the first cycle in which core 5
// is clocked, out of reset, not isolated and its quiesce request is low. The
// time grows by the same amount for every added cycle of model delay, so the
// controller overhead, the time with models that answer at once, is
// 2 T(1) - T(2), and the models' share at D = 1 is T(2) - T(1).
task automatic set_model_delay(input int dly);
  for (int d = 0; d < N_DOM; d++) begin
    for (int s = 0; s < N_SEG; s++) begin
      dom_on_delay[d][s]  = 16'(dly);
      dom_off_delay[d][s] = 16'(dly);
    end
    dom_save_delay[d]    = 16'(dly);
    dom_restore_delay[d] = 16'(dly);
    dom_release_delay[d] = 16'(dly);
  end
  for (int c = 0; c < N_CORE; c++) core_qdelay[c] = 16'(dly - 1);
  // Regulator slew and PLL lock are model delays too, so they scale with
  // the same factor and drop out of the overhead.
  for (int r = 0; r < N_RAIL; r++) rail_slew[r] = 16'(dly);
  for (int p = 0; p < N_PLL; p++) pll_lock_cycles[p] = 16'(20 * dly);
endtask

task automatic exit_time(input logic [N_DOM-1:0] chain, input string name, output int total);
  int p;
  int spent;
  rec_clear_all();
  raise_irq(5, p);
  spent = 0;
  while (!dom_running(
      5
  ) && spent < 3000) begin
    @(posedge i_clk);
    #1;
    spent++;
  end
  total = cyc - p;
  check(dom_running(5), $sformatf("%s: core 5 reaches running", name));
  wait_cycles(5);
  i_core_irq[5] = 1'b0;
  wait_cycles(10);
  for (int d = 0; d < N_DOM; d++) begin
    if (chain[d] && d != 5)
      compare_steps(d, 0, dom_kind(d), SC_EXIT, 0, 1'b1, $sformatf("%s: ancestor %0d exit", name, d
                    ));
  end
  compare_steps(5, 0, KIND_CORE, SC_EXIT, 0, 1'b1, $sformatf("%s: core 5 exit", name));
endtask

task automatic t_lat_exit();
  int                spent;
  int                idle_at;
  int                t1;
  int                t2;
  int                spec_run;
  logic              all_off;
  logic  [N_DOM-1:0] chain;
  string             name;
  wait_boot("lat_exit");
  note(
      "observation: from the cycle in which i_core_irq[5] rises to the first cycle with core 5 clocked, out of reset, not isolated and its quiesce request low");
  set_modes(MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS, MODE_ALWAYS);
  reg_wr(R_POLICY_DELAY, 32'h0002_0040);
  cluster_up(1, "lat_exit");
  // Rails stay at the top VID while their domains are off, so an exit never
  // waits on regulator slew and the overhead is the sequencing path alone.
  note("rail floors set to 0xFF: exits do not wait on regulator slew");
  reg_wr(R_RAIL_FLOOR0, 32'hFFFF_FFFF);
  reg_wr(R_RAIL_FLOOR0 + 4, 32'h0000_FFFF);
  chain = N_DOM'(1) << 5;

  // Depth 0: core 5 alone; 1: L2 1 too; 2: the LLC too; 3: the fabric too
  for (int depth = 0; depth < 4; depth++) begin
    for (int dly = 1; dly <= 2; dly++) begin
      set_model_delay(dly);
      if (depth == 1 && dly == 1) core_enter_wfi(16'h00F0, idle_at);
      else if (depth == 2 && dly == 1) begin
        wake_cores(16'h000E, "lat_exit cluster 0");
        core_enter_wfi(16'h00FF, idle_at);
      end else core_enter_wfi(16'h0020, idle_at);
      if (depth == 3 && dly == 1) begin
        wait_off(DOM_LLC, 6000, spent);
        reg_wr(R_DOM_OFF, 32'h1 << DOM_IO);
      end
      case (depth)
        0: begin
          wait_off(5, 3000, spent);
          name = "l2_running";
        end
        1: begin
          wait_off(DOM_L2_0 + 1, 3000, spent);
          chain = chain | (N_DOM'(1) << (DOM_L2_0 + 1));
          name  = "l2_off";
        end
        2: begin
          wait_off(DOM_LLC, 6000, spent);
          chain = chain | (N_DOM'(1) << DOM_LLC);
          name  = "llc_off";
        end
        default: begin
          wait_off(DOM_FABRIC, 8000, spent);
          chain = chain | (N_DOM'(1) << DOM_FABRIC);
          name  = "fabric_off";
        end
      endcase
      all_off = 1'b1;
      for (int d = 0; d < N_DOM; d++) if (chain[d] && !dom_is_off(d)) all_off = 1'b0;
      check(all_off, $sformatf("%s: core 5 and its ancestors in the chain are off", name));
      wait_cycles(10);
      if (dly == 1) exit_time(chain, name, t1);
      else exit_time(chain, name, t2);
    end

    // The specification's zero-delay RUN from the pin at the reset rush
    // budget, less the three cycles from the quiesce release at the pin to
    // RUN. Each L2, LLC or fabric level switches on in two pairs there.
    spec_run = 17 + 8 * depth - 3;
    measure($sformatf("lat_exit_%s_d1_cycles", name), t1);
    measure($sformatf("lat_exit_%s_d2_cycles", name), t2);
    measure($sformatf("lat_exit_%s_bfm_cycles_at_d1", name), t2 - t1);
    measure($sformatf("lat_exit_%s_overhead_cycles", name), 2 * t1 - t2);
    check_le($sformatf("%s: controller overhead of the exit within 40 cycles", name), 40,
             2 * t1 - t2);
    check_eq($sformatf(
             "%s: controller overhead equals the sequencer latency table (quiesce release %0d cycles from the pin)",
             name,
             spec_run
             ), spec_run, 2 * t1 - t2);
  end
endtask

// =============================================================================
// Test: lat_decision
// =============================================================================
// All 16 cores idle in one cycle in moving-average mode, so all 20 contexts
// need a break-even result. Observation points: a core's decision is seen
// when its quiesce request rises at the pin (two cycles after the decision
// reaches its sequencer), an L2's when DOM_STATE4, read back to back every
// two cycles, first shows it out of RUN. Both are measured from the cycle in
// which the idle pins rise and must be within 96 cycles. The power estimate
// runs at its highest rate throughout: the shortest window, and every class
// of every domain active in every cycle it can be, from the end of the first
// window on. Whether its datapath operations meet the burst depends on the
// window phase, which the test does not steer.
task automatic t_lat_decision();
  int          idle_at;
  int          q_at     [   N_CORE];
  int          l2_at    [N_CLUSTER];
  int          worst;
  int          worst_l2;
  int          spent;
  logic [31:0] data;
  logic        err;
  logic [31:0] power;
  wait_boot("lat_decision");
  reg_wr(R_EST_CTRL, 32'h0);
  uncore_activity = '1;
  for (int c = 0; c < N_CORE; c++) core_act_rate[c] = 8'hFF;

  // The new window code applies from the end of the reset window of 1024
  // ticks, whose package power shows that the estimate runs.
  power = 0;
  for (int i = 0; i < 100 && power == 0; i++) begin
    repeat (500) @(posedge i_clk);
    reg_rd(R_PKG_POWER, power);
  end
  check(power != 0, "the power estimate closed its first window");
  note(
      "observation: cores at the rise of o_core_quiesce_req, L2s at the first DOM_STATE4 read (accept cycle) that shows the L2 out of RUN");
  be_commit(coef(32'h1800, 32'h100, 32'h300, 32'h10, 32'h8889, 3), coef(
            32'h4000, 32'h100, 32'h100, 32'h40, 32'h8889, 16));
  set_fallback(8'h04);
  set_modes(MODE_MAVG, MODE_MAVG, MODE_MAVG, MODE_MAVG);
  wake_cores(16'hFFFE, "lat_decision");
  for (int c = 0; c < N_CORE; c++) q_at[c] = -1;
  for (int l = 0; l < N_CLUSTER; l++) l2_at[l] = -1;

  core_enter_wfi(16'hFFFF, idle_at);
  fork
    begin
      spent = 0;
      while (spent < 200) begin
        @(posedge i_clk);
        #1;
        spent++;
        for (int c = 0; c < N_CORE; c++)
        if (q_at[c] < 0 && o_core_quiesce_req[c]) q_at[c] = cyc - idle_at;
      end
    end
    begin
      for (int i = 0; i < 100; i++) begin
        apb_do(1'b0, R_DOM_STATE0 + 16, 32'h0, 4'h0, data, err);
        for (int l = 0; l < N_CLUSTER; l++)
        if (l2_at[l] < 0 && int'((data >> (8 * l)) & 32'h1F) != SEQ_RUN) l2_at[l] = cyc - idle_at;
      end
    end
  join

  worst = 0;
  for (int c = 0; c < N_CORE; c++) begin
    check(q_at[c] >= 0, $sformatf("core %0d decision seen (quiesce request)", c));
    if (q_at[c] > worst) worst = q_at[c];
  end
  worst_l2 = 0;
  for (int l = 0; l < N_CLUSTER; l++) begin
    check(l2_at[l] >= 0, $sformatf("L2 %0d decision seen (DOM_STATE out of RUN)", l));
    if (l2_at[l] > worst_l2) worst_l2 = l2_at[l];
  end
  measure("lat_decision_worst_core_cycles", worst);
  measure("lat_decision_worst_l2_cycles", worst_l2);
  check_le("every core decision within 96 cycles of the idle pins", 96, worst);
  check_le("every cluster decision within 96 cycles of the idle pins", 96, worst_l2);

endtask
