// =============================================================================
// pnc_harness.sv : design under test with its port models
// =============================================================================

// Ports carry the names of the benches' own signals, so that tb_top and
// tb_quality connect them with .* and their tests see the pins unchanged.
// L2 models, sensors, the APB master and the clock controller stay in the
// benches because the two benches model them differently.
module pnc_harness
  import pnc_pkg::*;
(
    // Clocks and resets
    input logic i_clk,
    input logic i_ref_clk,
    input logic por_n,
    input logic i_rst_n,
    input logic i_ref_rst_n,
    input logic chk_en,

    // Pins driven by the bench
    input logic                               i_psel,
    input logic                               i_penable,
    input logic                               i_pwrite,
    input logic [APB_ADDR_W-1:0]              i_paddr,
    input logic [APB_DATA_W-1:0]              i_pwdata,
    input logic [           3:0]              i_pstrb,
    input logic [           2:0]              i_pprot,
    input logic [ N_CLUSTER-1:0][DIRTY_W-1:0] i_l2_dirty_gray,
    input logic [ N_CLUSTER-1:0]              i_l2_flush_done,
    input logic [  N_SENSOR-1:0][ TEMP_W-1:0] i_sensor_temp,
    input logic [  N_SENSOR-1:0]              i_sensor_valid,
    input logic [    N_CORE-1:0]              i_core_irq,
    input logic [     N_DEV-1:0]              i_dev_wake,
    input logic                               i_ext_wake,
    input logic                               i_clk_ready,

    // Pins driven by the design or by the models here
    output logic [APB_DATA_W-1:0]              o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,
    output logic                               o_irq,
    output logic [    N_CORE-1:0]              i_core_idle,
    output logic [    N_CORE-1:0]              o_core_quiesce_req,
    output logic [    N_CORE-1:0]              i_core_quiesce_ack,
    output logic [     N_DOM-1:0][N_CLASS-1:0] i_dom_activity,
    output logic [ N_CLUSTER-1:0]              o_l2_flush_req,
    output logic [ N_CLUSTER-1:0]              o_l2_flush_abort,
    output logic [     N_DOM-1:0]              o_dom_clk_en,
    output logic [     N_DOM-1:0]              o_dom_iso,
    output logic [     N_DOM-1:0]              o_dom_rst_n,
    output logic [     N_DOM-1:0]              o_dom_save_req,
    output logic [     N_DOM-1:0]              i_dom_save_ack,
    output logic [     N_DOM-1:0]              o_dom_restore_req,
    output logic [     N_DOM-1:0]              i_dom_restore_ack,
    output logic [     N_RET-1:0]              o_dom_ret_req,
    output logic [     N_RET-1:0]              i_dom_ret_ack,
    output logic [     N_DOM-1:0][  N_SEG-1:0] o_dom_seg_en,
    output logic [     N_DOM-1:0][  N_SEG-1:0] i_dom_seg_ack,
    output logic [    N_RAIL-1:0][  VID_W-1:0] o_rail_vid,
    output logic [    N_RAIL-1:0]              o_rail_req,
    output logic [    N_RAIL-1:0]              i_rail_ack,
    output logic [     N_PLL-1:0][ FREQ_W-1:0] o_pll_freq,
    output logic [     N_PLL-1:0]              o_pll_update,
    output logic [     N_PLL-1:0]              o_pll_en,
    output logic [     N_PLL-1:0]              i_pll_lock,
    output logic                               o_thermal_trip,
    output logic [ N_CLUSTER-1:0]              o_cluster_throttle,
    output logic                               o_clk_req,

    // Model settings
    input logic [N_CORE-1:0]              core_wfi,
    input logic [      15:0]              core_qdelay      [N_CORE],
    input logic [      15:0]              core_wake_delay  [N_CORE],
    input logic [       7:0]              core_act_rate    [N_CORE],
    input logic [ N_SEG-1:0][       15:0] dom_on_delay     [ N_DOM],
    input logic [ N_SEG-1:0][       15:0] dom_off_delay    [ N_DOM],
    input logic [ N_SEG-1:0]              dom_stuck_on     [ N_DOM],
    input logic [ N_SEG-1:0]              dom_stuck_off    [ N_DOM],
    input logic [      15:0]              dom_save_delay   [ N_DOM],
    input logic [      15:0]              dom_restore_delay[ N_DOM],
    input logic [      15:0]              dom_release_delay[ N_DOM],
    input logic [ N_DOM-1:0]              dom_save_stuck,
    input logic [ N_DOM-1:0]              dom_restore_stuck,
    input logic [      15:0]              dom_ret_delay    [ N_DOM],
    input logic [      15:0]              dom_ret_rel_delay[ N_DOM],
    input logic [ N_DOM-1:0]              dom_ret_stuck_low,
    input logic [ N_DOM-1:0]              dom_ret_stuck_high,
    input logic [      15:0]              dom_ret_drop_after[N_DOM],
    input logic [ N_DOM-1:0]              dom_ret_drop,
    input logic [ N_DOM-1:0]              dom_ret_take_late,
    input logic [ VID_W-1:0]              rail_boot_vid    [N_RAIL],
    input logic [      15:0]              rail_slew        [N_RAIL],
    input logic [      15:0]              rail_settle      [N_RAIL],
    input logic [N_RAIL-1:0]              rail_stuck,
    input logic [N_RAIL-1:0]              rail_withhold,
    input logic [      15:0]              pll_lock_cycles  [ N_PLL],
    input logic [ N_PLL-1:0]              pll_stuck,
    input logic [ N_PLL-1:0]              pll_withhold,
    input logic [ N_DOM-1:0][N_CLASS-1:0] uncore_activity,
    input logic                           bfm_rand_en,
    input logic [      31:0]              bfm_seed,

    // Model status
    output logic [N_CORE-1:0]             core_awake,
    output logic [N_CORE-1:0]             core_executing,
    output logic [N_CORE-1:0][      31:0] core_wakes,
    output logic [ N_DOM-1:0]             dom_pg,
    output logic [ N_DOM-1:0]             dom_off,
    output logic [ N_DOM-1:0]             dom_saved,
    output logic [ N_DOM-1:0]             dom_unsaved,
    output logic [ N_DOM-1:0]             dom_need_restore,
    output logic [ N_DOM-1:0]             dom_state_lost,
    output logic [ N_DOM-1:0][      15:0] dom_err_lost,
    output logic [ N_DOM-1:0][      15:0] dom_err_exposed,
    output logic [ N_DOM-1:0][      15:0] dom_saves,
    output logic [ N_DOM-1:0][      15:0] dom_restores,
    output logic [ N_DOM-1:0]             dom_ret_held,
    output logic [ N_DOM-1:0][      15:0] dom_ret_captures,
    output logic [ N_DOM-1:0][      15:0] dom_ret_puts,
    output logic [ N_DOM-1:0][      15:0] dom_ret_drops,
    output logic [ N_DOM-1:0][      15:0] dom_err_ret_order,
    output logic [ N_DOM-1:0][      15:0] dom_err_token,
    output logic [ N_DOM-1:0][      15:0] dom_token_checks,
    output logic [N_RAIL-1:0][ VID_W-1:0] rail_vout,
    output logic [N_RAIL-1:0][      15:0] rail_moves,
    output logic [ N_PLL-1:0][FREQ_W-1:0] pll_freq_out,
    output logic [ N_PLL-1:0][      15:0] pll_relocks,

    // Model response records
    output logic [N_CORE-1:0]            core_busy,
    output logic [N_CORE-1:0][     15:0] core_resp_last,
    output logic [ N_DOM-1:0][N_SEG-1:0] dom_seg_busy,
    output logic [ N_DOM-1:0]            dom_save_busy,
    output logic [ N_DOM-1:0]            dom_restore_busy,
    output logic [ N_DOM-1:0][     15:0] dom_on_resp_last,
    output logic [ N_DOM-1:0][     15:0] dom_restore_resp_last,
    output logic [N_RAIL-1:0]            rail_busy,
    output logic [N_RAIL-1:0]            rail_withheld,
    output logic [N_RAIL-1:0][     15:0] rail_resp_last,
    output logic [ N_PLL-1:0]            pll_busy,
    output logic [ N_PLL-1:0]            pll_withheld,
    output logic [ N_PLL-1:0][     15:0] pll_resp_last
);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  pnc_top u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ref_clk         (i_ref_clk),
      .i_ref_rst_n       (i_ref_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .i_core_idle       (i_core_idle),
      .o_core_quiesce_req(o_core_quiesce_req),
      .i_core_quiesce_ack(i_core_quiesce_ack),
      .i_dom_activity    (i_dom_activity),
      .i_l2_dirty_gray   (i_l2_dirty_gray),
      .o_l2_flush_req    (o_l2_flush_req),
      .o_l2_flush_abort  (o_l2_flush_abort),
      .i_l2_flush_done   (i_l2_flush_done),
      .o_dom_clk_en      (o_dom_clk_en),
      .o_dom_iso         (o_dom_iso),
      .o_dom_rst_n       (o_dom_rst_n),
      .o_dom_save_req    (o_dom_save_req),
      .i_dom_save_ack    (i_dom_save_ack),
      .o_dom_restore_req (o_dom_restore_req),
      .i_dom_restore_ack (i_dom_restore_ack),
      .o_dom_ret_req     (o_dom_ret_req),
      .i_dom_ret_ack     (i_dom_ret_ack),
      .o_dom_seg_en      (o_dom_seg_en),
      .i_dom_seg_ack     (i_dom_seg_ack),
      .o_rail_vid        (o_rail_vid),
      .o_rail_req        (o_rail_req),
      .i_rail_ack        (i_rail_ack),
      .o_pll_freq        (o_pll_freq),
      .o_pll_update      (o_pll_update),
      .o_pll_en          (o_pll_en),
      .i_pll_lock        (i_pll_lock),
      .i_sensor_temp     (i_sensor_temp),
      .i_sensor_valid    (i_sensor_valid),
      .i_core_irq        (i_core_irq),
      .i_dev_wake        (i_dev_wake),
      .i_ext_wake        (i_ext_wake),
      .o_thermal_trip    (o_thermal_trip),
      .o_cluster_throttle(o_cluster_throttle),
      .o_clk_req         (o_clk_req),
      .i_clk_ready       (i_clk_ready)
  );

  // ===========================================================================
  // Activity plant for the capping tests
  // ===========================================================================
  logic [N_CORE-1:0][N_CLASS-1:0] core_activity;
  logic [         7:0]              plant_core_rate[N_CORE];

  pnc_cap_plant u_plant (
      .i_clk            (i_clk),
      .i_por_n          (por_n),
      .i_pll_freq       (pll_freq_out),
      .i_pll_lock       (i_pll_lock),
      .i_dom_clk_en     (o_dom_clk_en),
      .i_core_rate      (core_act_rate),
      .i_core_activity  (core_activity),
      .i_uncore_activity(uncore_activity),
      .o_core_rate      (plant_core_rate),
      .o_dom_activity   (i_dom_activity)
  );

  // ===========================================================================
  // Core models
  // ===========================================================================
  for (genvar c = 0; c < N_CORE; c++) begin : g_core
    pnc_core_bfm #(
        .ID(c)
    ) u_core (
        .i_clk          (i_clk),
        .i_cold_rst_n   (i_rst_n),
        .i_clk_en       (o_dom_clk_en[c]),
        .i_rst_n        (o_dom_rst_n[c]),
        .i_iso          (o_dom_iso[c]),
        .i_pwr_good     (dom_pg[c]),
        .i_irq          (i_core_irq[c]),
        .i_quiesce_req  (o_core_quiesce_req[c]),
        .o_quiesce_ack  (i_core_quiesce_ack[c]),
        .o_idle         (i_core_idle[c]),
        .o_activity     (core_activity[c]),
        .i_wfi          (core_wfi[c]),
        .i_quiesce_delay(core_qdelay[c]),
        .i_wake_delay   (core_wake_delay[c]),
        .i_act_rate     (plant_core_rate[c]),
        .i_rand_en      (bfm_rand_en),
        .i_seed         (bfm_seed),
        .o_awake        (core_awake[c]),
        .o_executing    (core_executing[c]),
        .o_wakes        (core_wakes[c]),
        .o_busy         (core_busy[c]),
        .o_resp_last    (core_resp_last[c])
    );
  end

  // ===========================================================================
  // Domain models
  // ===========================================================================
  // Domains without retention see a request that never rises
  logic [N_DOM-1:0] dom_ret_req;
  logic [N_DOM-1:0] dom_ret_ack;

  assign dom_ret_req   = N_DOM'(o_dom_ret_req);
  assign i_dom_ret_ack = dom_ret_ack[N_RET-1:0];

  for (genvar d = 0; d < N_DOM; d++) begin : g_dom
    pnc_domain_bfm #(
        .ID(d)
    ) u_dom (
        .i_clk              (i_clk),
        .i_por_n            (por_n),
        .i_cold_rst_n       (i_rst_n),
        .i_chk_en           (chk_en),
        .i_seg_en           (o_dom_seg_en[d]),
        .o_seg_ack          (i_dom_seg_ack[d]),
        .i_clk_en           (o_dom_clk_en[d]),
        .i_iso              (o_dom_iso[d]),
        .i_rst_n            (o_dom_rst_n[d]),
        .i_save_req         (o_dom_save_req[d]),
        .o_save_ack         (i_dom_save_ack[d]),
        .i_restore_req      (o_dom_restore_req[d]),
        .o_restore_ack      (i_dom_restore_ack[d]),
        .i_ret_req          (dom_ret_req[d]),
        .o_ret_ack          (dom_ret_ack[d]),
        .i_seg_on_delay     (dom_on_delay[d]),
        .i_seg_off_delay    (dom_off_delay[d]),
        .i_seg_stuck_on     (dom_stuck_on[d]),
        .i_seg_stuck_off    (dom_stuck_off[d]),
        .i_save_delay       (dom_save_delay[d]),
        .i_restore_delay    (dom_restore_delay[d]),
        .i_release_delay    (dom_release_delay[d]),
        .i_save_stuck       (dom_save_stuck[d]),
        .i_restore_stuck    (dom_restore_stuck[d]),
        .i_rand_en          (bfm_rand_en),
        .i_seed             (bfm_seed),
        .i_ret_delay        (dom_ret_delay[d]),
        .i_ret_rel_delay    (dom_ret_rel_delay[d]),
        .i_ret_stuck_low    (dom_ret_stuck_low[d]),
        .i_ret_stuck_high   (dom_ret_stuck_high[d]),
        .i_ret_drop_after   (dom_ret_drop_after[d]),
        .i_ret_drop         (dom_ret_drop[d]),
        .i_ret_take_late    (dom_ret_take_late[d]),
        .o_pwr_good         (dom_pg[d]),
        .o_pwr_off          (dom_off[d]),
        .o_saved            (dom_saved[d]),
        .o_unsaved          (dom_unsaved[d]),
        .o_need_restore     (dom_need_restore[d]),
        .o_state_lost       (dom_state_lost[d]),
        .o_err_lost         (dom_err_lost[d]),
        .o_err_exposed      (dom_err_exposed[d]),
        .o_saves            (dom_saves[d]),
        .o_restores         (dom_restores[d]),
        .o_ret_held         (dom_ret_held[d]),
        .o_ret_captures     (dom_ret_captures[d]),
        .o_ret_puts         (dom_ret_puts[d]),
        .o_ret_drops        (dom_ret_drops[d]),
        .o_err_ret_order    (dom_err_ret_order[d]),
        .o_err_token        (dom_err_token[d]),
        .o_token_checks     (dom_token_checks[d]),
        .o_seg_busy         (dom_seg_busy[d]),
        .o_save_busy        (dom_save_busy[d]),
        .o_restore_busy     (dom_restore_busy[d]),
        .o_on_resp_last     (dom_on_resp_last[d]),
        .o_restore_resp_last(dom_restore_resp_last[d])
    );
  end

  // ===========================================================================
  // Regulators and PLLs
  // ===========================================================================
  for (genvar r = 0; r < N_RAIL; r++) begin : g_rail
    pnc_rail_bfm #(
        .ID(r)
    ) u_rail (
        .i_clk          (i_clk),
        .i_por_n        (por_n),
        .i_vid          (o_rail_vid[r]),
        .i_req          (o_rail_req[r]),
        .o_ack          (i_rail_ack[r]),
        .i_boot_vid     (rail_boot_vid[r]),
        .i_slew_cycles  (rail_slew[r]),
        .i_settle_cycles(rail_settle[r]),
        .i_stuck        (rail_stuck[r]),
        .i_withhold     (rail_withhold[r]),
        .i_rand_en      (bfm_rand_en),
        .i_seed         (bfm_seed),
        .o_vout         (rail_vout[r]),
        .o_moves        (rail_moves[r]),
        .o_busy         (rail_busy[r]),
        .o_withheld     (rail_withheld[r]),
        .o_resp_last    (rail_resp_last[r])
    );
  end

  for (genvar p = 0; p < N_PLL; p++) begin : g_pll
    pnc_pll_bfm #(
        .ID(p)
    ) u_pll (
        .i_clk        (i_clk),
        .i_por_n      (por_n),
        .i_en         (o_pll_en[p]),
        .i_update     (o_pll_update[p]),
        .i_freq       (o_pll_freq[p]),
        .o_lock       (i_pll_lock[p]),
        .i_lock_cycles(pll_lock_cycles[p]),
        .i_stuck      (pll_stuck[p]),
        .i_withhold   (pll_withhold[p]),
        .i_rand_en    (bfm_rand_en),
        .i_seed       (bfm_seed),
        .o_freq_out   (pll_freq_out[p]),
        .o_relocks    (pll_relocks[p]),
        .o_busy       (pll_busy[p]),
        .o_withheld   (pll_withheld[p]),
        .o_resp_last  (pll_resp_last[p])
    );
  end

  // ===========================================================================
  // Time base preset
  // ===========================================================================
  // Testbench deposit, not a design feature: no port moves the time base, so
  // a test that needs NOW near its wrap forces the always-on Gray count. The
  // force is applied just after a tick and released before the next one, so
  // the count keeps the value and steps on from it, and the control domain
  // takes the new value through its own synchronizer. The jump breaks the
  // one-step properties of the time base, so the assertions of pnc_rst_clk
  // are off until the value has crossed. Call it with the control clock
  // running and no package handoff in progress. The task is static because
  // Icarus takes no automatic variable in a force.
  logic [TICK_W-1:0] preset_gray;

  task preset_time_base(input logic [TICK_W-1:0] value);
    preset_gray = value ^ (value >> 1);
`ifdef GLS
    // The netlist has no Gray count to force, so a test that needs one fails
    $display("FAIL preset_time_base: no time base to force in the netlist");
    $finish;
`else
`ifdef VERILATOR
    $assertoff(0, u_dut.u_rst_clk);
`endif
    do @(posedge i_ref_clk); while (u_dut.u_rst_clk.u_aon.prescale_r != 1);
    #1;
    force u_dut.u_rst_clk.u_aon.gray_r = preset_gray;
    @(posedge i_ref_clk);
    #1;
    release u_dut.u_rst_clk.u_aon.gray_r;
    repeat (4) @(posedge i_ref_clk);
`ifdef VERILATOR
    $asserton(0, u_dut.u_rst_clk);
`endif
`endif
  endtask

endmodule
